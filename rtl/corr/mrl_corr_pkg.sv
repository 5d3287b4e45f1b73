// Correlator channel types

package mrl_corr_pkg;

  import mrl_pkg::*;

  localparam int CARRIER_PHASE_W = 64;
  localparam int WINDOW_W = 4;
  localparam int WEIGHT_W = 7;
  localparam int WIPE_W = 6;
  localparam int PRODUCT_W = WIPE_W + REPLICA_W - 1;
  localparam int CROSS_W = NCO_W - REPLICA_FRAC_SHIFT + 1;
  localparam logic [NCO_W-1:0] HALF_STEP = 32'h0800_0000;

  // Running state of one channel
  typedef struct packed {
    ch_mode_e                          mode;
    run_tag_t                          tag;
    logic                              armed;
    logic                              running;
    logic                              restart;
    logic [CHIP_W-1:0]                 chip;
    logic [NCO_W-1:0]                  code_phase;
    logic [NCO_W-1:0]                  code_step;
    logic [9:0]                        g1;
    logic [9:0]                        g2;
    logic [WINDOW_W-1:0]               window;
    logic signed [CARRIER_PHASE_W-1:0] carrier_phase;
    logic signed [NCO_W-1:0]           carrier_step;
    logic [MS_IN_BIT_W-1:0]            ms_in_bit;
    logic [BIT_COUNT_W-1:0]            bit_count;
    logic                              bit_synced;
    spacing_e                          spacing;
    logic                              spacing_pending;
    spacing_e                          spacing_next;
    logic [PROFILE_W-1:0]              profile;
    logic                              profile_pending;
    logic [PROFILE_W-1:0]              profile_next;
    logic [DUMP_MS_W-1:0]              dump_ms;
  } ch_state_t;

  // Scheduled rate change (UPD_RATES or UPD_TRACK)
  typedef struct packed {
    logic                    valid;
    logic                    track;
    sample_index_t           apply_index;
    logic [NCO_W-1:0]        code_step;
    logic signed [NCO_W-1:0] carrier_step;
  } rate_slot_t;

  // Scheduled ms alignment (UPD_ALIGN)
  typedef struct packed {
    logic                   valid;
    sample_index_t          apply_index;
    logic [MS_IN_BIT_W-1:0] ms_offset;
  } align_slot_t;

  // Dump fields fixed at the boundary sample
  typedef struct packed {
    run_tag_t               tag;
    ch_mode_e               mode;
    logic [PROFILE_W-1:0]   profile;
    logic [DUMP_MS_W-1:0]   length_ms;
    spacing_e               spacing;
    logic                   bit_synced;
    logic [MS_IN_BIT_W-1:0] ms_in_bit;
    logic [BIT_COUNT_W-1:0] bit_count;
    sample_index_t          sample_index;
  } dump_meta_t;

  // Six correlation sums
  typedef struct packed {
    logic signed [ACC_W-1:0] ie;
    logic signed [ACC_W-1:0] qe;
    logic signed [ACC_W-1:0] ip;
    logic signed [ACC_W-1:0] qp;
    logic signed [ACC_W-1:0] il;
    logic signed [ACC_W-1:0] ql;
  } sums_t;

  // Reverse chip steps of G1 and G2
  // The shift moves stage k to k + 1, so the lost stage 10 is recovered from the feedback bit.
  function automatic logic [9:0] g1_previous(logic [9:0] state);
    return {state[0] ^ state[3], state[9:1]};
  endfunction

  function automatic logic [9:0] g2_previous(logic [9:0] state);
    return {state[0] ^ state[2] ^ state[3] ^ state[6] ^ state[8] ^ state[9], state[9:1]};
  endfunction

  // Dump boundary test for a dump length of K ms
  function automatic logic ms_ends_dump(logic [MS_IN_BIT_W-1:0] ms_in_bit,
                                        logic [DUMP_MS_W-1:0] dump_ms);
    case (dump_ms)
      5'd2: return ms_in_bit[0] == 1'b0;
      5'd4: return ms_in_bit[1:0] == 2'd0;
      5'd5:
      return ms_in_bit == 5'd0 || ms_in_bit == 5'd5 || ms_in_bit == 5'd10 || ms_in_bit == 5'd15;
      5'd10: return ms_in_bit == 5'd0 || ms_in_bit == 5'd10;
      5'd20: return ms_in_bit == 5'd0;
      default: return 1'b1;
    endcase
  endfunction

endpackage
