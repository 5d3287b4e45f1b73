// Timestamp scoreboard

typedef struct {
  bit [1:0] source;
  bit [7:0] seq;
  bit exact;
  stamp_t stamp;
  local_time_t truth;
  real cycle_ns;
  longint cycle;
  bit need_fine;
  bit need_coarse;
} expect_t;

class TtsStampBoard;
  TtsModel model;
  expect_t expected[3][$];
  stamp_t received[3][bit [7:0]];
  string failures[$];

  // Figures
  int scored[3];
  int skipped[3];
  int fine_count;
  int coarse_count;
  bit require_fine;
  bit require_coarse;
  real rx_errors[$];
  real rx_coarse_errors[$];
  real pulse_errors[$];

  function new(TtsModel reference);
    model = reference;
    clear_figures();
  endfunction

  function void clear_figures();
    foreach (scored[i]) begin
      scored[i]  = 0;
      skipped[i] = 0;
    end
    fine_count = 0;
    coarse_count = 0;
    require_fine = 0;
    require_coarse = 0;
    rx_errors.delete();
    rx_coarse_errors.delete();
    pulse_errors.delete();
  endfunction

  function void fail(string text);
    if (failures.size() < 32) failures.push_back(text);
  endfunction

  // The fine flag a receive stamp must have is fixed when its mark is expected
  function void expect_stamp(expect_t item);
    item.need_fine   = require_fine;
    item.need_coarse = require_coarse;
    expected[item.source].push_back(item);
  endfunction

  // Drop every expectation, as a core reset empties the FIFO
  function void flush();
    foreach (expected[i]) expected[i].delete();
  endfunction

  function int outstanding();
    return expected[0].size() + expected[1].size() + expected[2].size();
  endfunction

  // Stamp minus a local time, in ns
  function real difference(stamp_t stamp, local_time_t truth);
    return real'(longint'(stamp.sec) - truth.sec) * real'(model.second_length()) + real'(stamp.ns) +
        real'(stamp.frac) / 65536.0 - truth.ns;
  endfunction

  static function string show(stamp_t stamp);
    return $sformatf(
        "%0d s %0d ns %0d/65536 seq %0d fine %b",
        stamp.sec,
        stamp.ns,
        stamp.frac,
        stamp.seq,
        stamp.fine
    );
  endfunction

  // Score one popped entry against its expectation, found by source and sequence number
  function void score(stamp_t stamp);
    expect_t item;
    real error_ns;
    real limit;
    if (stamp.source > 2) begin
      fail($sformatf("entry with source %0d", stamp.source));
      return;
    end
    received[stamp.source][stamp.seq] = stamp;

    // Skip expectations dropped by a full FIFO
    while (expected[stamp.source].size() > 0 && expected[stamp.source][0].seq != stamp.seq &&
           expected[stamp.source].size() > 1) begin
      void'(expected[stamp.source].pop_front());
      skipped[stamp.source]++;
    end
    if (expected[stamp.source].size() == 0 || expected[stamp.source][0].seq != stamp.seq) begin
      fail($sformatf("unexpected %s stamp %s", source_name(stamp.source), show(stamp)));
      return;
    end
    item = expected[stamp.source].pop_front();
    scored[stamp.source]++;

    // Transmit stamps are exact
    if (item.exact) begin
      if (stamp.sec != item.stamp.sec || stamp.ns != item.stamp.ns || stamp.frac != item.stamp.frac ||
          !stamp.fine)
        fail($sformatf("transmit stamp %s, model %s", show(stamp), show(item.stamp)));
      return;
    end
    error_ns = difference(stamp, item.truth);

    // Receive stamps within 1 ns when fine, else within one cycle
    if (stamp.source == 2'd1) begin
      if (stamp.fine) begin
        fine_count++;
        if (item.need_coarse)
          fail($sformatf("receive stamp %s has the fine flag (cycle %0d)", show(stamp), item.cycle
               ));
        rx_errors.push_back(error_ns);
        if (error_ns > 1.0 || error_ns < -1.0)
          fail($sformatf(
               "receive stamp %s is %.3f ns from true time (cycle %0d)",
               show(
                   stamp
               ),
               error_ns,
               item.cycle
               ));
      end else begin
        coarse_count++;
        rx_coarse_errors.push_back(error_ns);
        if (item.need_fine)
          fail($sformatf("receive stamp %s has no fine flag (cycle %0d)", show(stamp), item.cycle));
        if (error_ns > item.cycle_ns + 0.001 || error_ns < -item.cycle_ns - 0.001)
          fail($sformatf("coarse receive stamp %s is %.3f ns from true time", show(stamp), error_ns
               ));
      end
      return;
    end

    // Pulse stamps within a quarter cycle, with the rounding of a 2^-16 ns stamp
    limit = item.cycle_ns / 4.0 + 1.0 / 65536.0 + 0.001;
    pulse_errors.push_back(error_ns);
    if (!stamp.fine) fail($sformatf("pulse stamp %s has no fine flag", show(stamp)));
    if (error_ns > limit || error_ns < -limit)
      fail($sformatf(
           "pulse stamp %s is %.3f ns from true time (cycle %0d)", show(stamp), error_ns, item.cycle
           ));
  endfunction

  static function string source_name(bit [1:0] source);
    case (source)
      2'd0: return "transmit";
      2'd1: return "receive";
      default: return "pulse";
    endcase
  endfunction
endclass

// Mean, RMS about zero and largest magnitude of a list
function automatic void statistics(real values[$], output real mean, output real rms,
                                   output real worst);
  real sum;
  real square;
  sum = 0.0;
  square = 0.0;
  worst = 0.0;
  foreach (values[i]) begin
    sum += values[i];
    square += values[i] * values[i];
    if ((values[i] < 0 ? -values[i] : values[i]) > worst)
      worst = values[i] < 0 ? -values[i] : values[i];
  end
  mean = values.size() > 0 ? sum / real'(values.size()) : 0.0;
  rms  = values.size() > 0 ? $sqrt(square / real'(values.size())) : 0.0;
endfunction
