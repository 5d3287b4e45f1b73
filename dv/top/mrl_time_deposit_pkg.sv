// Counter deposit requests

package mrl_time_deposit_pkg;
  typedef enum {
    DEPOSIT_NONE,
    DEPOSIT_CYCLE,
    DEPOSIT_SAMPLE
  } deposit_kind_e;

  deposit_kind_e request;
  longint unsigned value;
  longint unsigned replaced;
  int bound_deposits;
endpackage
