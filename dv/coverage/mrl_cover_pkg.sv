// Test plan cover points

package mrl_cover_pkg;
  typedef enum int {
    LATE_START,
    IDLE_REPLACES_WAITING,
    BUSY_SLOT_REFUSAL,
    EPOCHS_ON_ONE_SAMPLE,
    EPOCH_AT_32,
    EPOCH_BELOW_32,
    FIFO_ROOM_RULE,
    FLUSH_DURING_COPY,
    FLUSH_BETWEEN_RECORDS,
    FLUSH_NEAR_STROBE,
    POP_WHILE_FLUSH_WAITS,
    PPS_COMMIT_AROUND_EDGE,
    PPS_COMMIT_DEFERRED,
    PPS_COMMIT_TARGET_PAST,
    PPS_OFFSET_REFUSED,
    EVENT_MERGE,
    EVENT_FIFO_OVERFLOW,
    DUMP_IN_SERVICE_AT_IDLE,
    RESET_IN_ACCESS,
    RESET_DURING_COPY,
    RESET_DURING_PULSE,
    ACCESS_AND_STROBE_IN_CYCLE_0
  } point_e;

  class mrl_cover_points;
    point_e point;

    covergroup test_plan_cg;
      cp_test_plan: coverpoint point {
        bins late_start = {LATE_START};
        bins idle_replaces_waiting = {IDLE_REPLACES_WAITING};
        bins busy_slot_refusal = {BUSY_SLOT_REFUSAL};
        bins epochs_on_one_sample = {EPOCHS_ON_ONE_SAMPLE};
        bins epoch_at_32 = {EPOCH_AT_32};
        bins epoch_below_32 = {EPOCH_BELOW_32};
        bins fifo_room_rule = {FIFO_ROOM_RULE};
        bins flush_during_copy = {FLUSH_DURING_COPY};
        bins flush_between_records = {FLUSH_BETWEEN_RECORDS};
        bins flush_near_strobe = {FLUSH_NEAR_STROBE};
        bins pop_while_flush_waits = {POP_WHILE_FLUSH_WAITS};
        bins pps_commit_around_edge = {PPS_COMMIT_AROUND_EDGE};
        bins pps_commit_deferred = {PPS_COMMIT_DEFERRED};
        bins pps_commit_target_past = {PPS_COMMIT_TARGET_PAST};
        bins pps_offset_refused = {PPS_OFFSET_REFUSED};
        bins event_merge = {EVENT_MERGE};
        bins event_fifo_overflow = {EVENT_FIFO_OVERFLOW};
        bins dump_in_service_at_idle = {DUMP_IN_SERVICE_AT_IDLE};
        bins reset_in_access = {RESET_IN_ACCESS};
        bins reset_during_copy = {RESET_DURING_COPY};
        bins reset_during_pulse = {RESET_DURING_PULSE};
        bins access_and_strobe_in_cycle_0 = {ACCESS_AND_STROBE_IN_CYCLE_0};
      }
    endgroup

    function new();
      test_plan_cg = new();
    endfunction
  endclass

  mrl_cover_points points;
  int unsigned counts[point_e];

  // Count one occurrence of a point
  function automatic void hit(point_e point);
    if (points == null) points = new();
    points.point = point;
    points.test_plan_cg.sample();
    if (!counts.exists(point)) $display("   cover: %s first hit", point.name());
    counts[point]++;
  endfunction

  // Create the group at time 0, so that a bench that hits nothing still writes every bin
  function automatic void open();
    if (points == null) points = new();
  endfunction
endpackage
