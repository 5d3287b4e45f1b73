// Time of day and register model

typedef struct {
  bit                 rst_n;
  bit                 psel;
  bit                 penable;
  bit                 pwrite;
  bit [11:0]          paddr;
  bit [31:0]          pwdata;
  bit [3:0]           pstrb;
  bit signed [31:0]   servo_rate;
  bit                 servo_rate_enable;
  bit                 step_valid;
  bit signed [47:0]   step_offset;
  bit [IRQ_W-1:0]     events;
} tod_inputs_t;

class TodModel;
  localparam longint unsigned SEC_MASK = 64'hFFFF_FFFF_FFFF;

  // Settings
  int unsigned       incr_ns;
  longint unsigned   incr_frac;
  int                rate;
  longint unsigned   second;
  longint unsigned   shadow_ns;
  longint unsigned   shadow_sec;
  longint unsigned   shadow_frac;
  longint            slew_offset;
  longint unsigned   slew_rate;
  bit                pps_enable;
  longint unsigned   pps_width;

  // Time of day, addend and slew
  longint unsigned   sec;
  longint unsigned   subsec;
  longint unsigned   addend;
  bit                valid;
  bit signed [71:0]  remain;

  // Set or step taken in the previous cycle
  bit                pending_set;
  bit                pending_step;
  bit                pending_servo;
  longint unsigned   pending_ns;
  longint unsigned   pending_sec;
  longint unsigned   pending_frac;
  longint            pending_offset;

  // PPS
  bit                pps;
  bit                pps_edge;
  bit                pps_skip;
  longint unsigned   pps_remain;
  int unsigned       residual;
  longint unsigned   pps_sec;
  int unsigned       pps_count;
  int unsigned       pps_skipped;
  bit                slew_done;

  // Holding registers
  longint unsigned   hold_sec;
  longint unsigned   hold_frac;
  longint unsigned   hold_pps_sec;

  // Global registers and the stub regions
  int unsigned       scratch;
  bit [IRQ_W-1:0]    int_status;
  bit [IRQ_W-1:0]    int_enable;
  int unsigned       stub_word[3][32];

  // APB state
  bit [11:0]         setup_addr;
  bit                setup_write;
  bit                read_wait;
  bit [31:0]         read_data;
  bit                read_error;

  function new();
    reset();
  endfunction

  function void reset();
    incr_ns = 8;
    incr_frac = 0;
    rate = 0;
    second = 1_000_000_000;
    shadow_ns = 0;
    shadow_sec = 0;
    shadow_frac = 0;
    slew_offset = 0;
    slew_rate = 0;
    pps_enable = 0;
    pps_width = 12_500_000;
    sec = 0;
    subsec = 0;
    addend = 0;
    valid = 0;
    remain = 0;
    pending_set = 0;
    pending_step = 0;
    pending_servo = 0;
    pps = 0;
    pps_edge = 0;
    pps_skip = 0;
    pps_remain = 0;
    residual = 0;
    pps_sec = 0;
    pps_count = 0;
    pps_skipped = 0;
    hold_sec = 0;
    hold_frac = 0;
    hold_pps_sec = 0;
    scratch = 0;
    int_status = 0;
    int_enable = 0;
    read_wait = 0;
    read_data = 0;
    read_error = 0;
    slew_done = 0;
  endfunction

  function longint unsigned ns();
    return subsec >> 32;
  endfunction

  function longint unsigned frac();
    return subsec & 64'hFFFF_FFFF;
  endfunction

  function longint unsigned increment();
    return (longint'(incr_ns) << 32) | incr_frac;
  endfunction

  function bit slew_busy();
    return remain != 0;
  endfunction

  // Is the address known, and may it be written
  function bit tod_known(bit [7:0] offset, output bit read_only);
    read_only = 0;
    case (offset)
      8'h10, 8'h14, 8'h18, 8'h1C, 8'h44, 8'h48, 8'h58, 8'h5C, 8'h60, 8'h64, 8'h68: begin
        read_only = 1;
        return 1;
      end
      8'h00, 8'h04, 8'h08, 8'h0C, 8'h20, 8'h24, 8'h28, 8'h2C, 8'h30, 8'h34, 8'h38, 8'h3C, 8'h40,
          8'h50, 8'h54:
      return 1;
      default: return 0;
    endcase
  endfunction

  function bit refused(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strobe,
                       bit servo_step);
    bit read_only;
    bit [7:0] offset = addr[7:0];
    if (write && strobe != 4'hF) return 1;
    case (addr[11:8])
      4'h0: begin
        case (offset)
          8'h00, 8'h04, 8'h18: return write;
          8'h08, 8'h10, 8'h14: return 0;
          default: return 1;
        endcase
      end
      4'h1: begin
        if (!tod_known(offset, read_only)) return 1;
        if (!write) return 0;
        if (read_only) return 1;
        case (offset)
          8'h00: return data[3:0] == 0;
          8'h0C: return data[29:0] < 1000 || data[29:0] > 1_000_000_000 || servo_step;
          8'h30:
          return !(data[1:0] == 2'b01 || data[1:0] == 2'b10) || shadow_ns >= second || slew_busy();
          8'h40: begin
            if (data[1:0] == 2'b11) return 1;
            if (data[1:0] == 2'b01)
              return slew_busy() || slew_rate == 0 || 2 * slew_rate > increment();
            return 0;
          end
          8'h54: return data == 0;
          default: return 0;
        endcase
      end
      4'h2, 4'h3, 4'h4: return offset >= 8'h80 || (write && offset == 8'h7C);
      default: return 1;
    endcase
  endfunction

  function bit [31:0] remain_word();
    bit signed [71:0] shifted = remain >>> 16;
    if (shifted > 72'sh7FFF_FFFF) return 32'h7FFF_FFFF;
    if (shifted < -72'sh8000_0000) return 32'h8000_0000;
    return shifted[31:0];
  endfunction

  function bit [31:0] read_value(bit [11:0] addr);
    bit [7:0] offset = addr[7:0];
    case (addr[11:8])
      4'h0:
      case (offset)
        8'h00: return 32'h4D54_5453;
        8'h04: return 32'h0001_0000;
        8'h08: return scratch;
        8'h10: return 32'(int_status);
        8'h14: return 32'(int_enable);
        8'h18: return 32'(int_status & int_enable);
        default: return 0;
      endcase
      4'h1:
      case (offset)
        8'h00: return incr_ns;
        8'h04: return 32'(incr_frac);
        8'h08: return rate;
        8'h0C: return 32'(second);
        8'h10: return 32'(ns());
        8'h14: return 32'(hold_sec);
        8'h18: return 32'(hold_sec >> 32);
        8'h1C: return 32'(hold_frac);
        8'h20: return 32'(shadow_ns);
        8'h24: return 32'(shadow_sec);
        8'h28: return 32'(shadow_sec >> 32);
        8'h2C: return 32'(shadow_frac);
        8'h34: return 32'(slew_offset);
        8'h38: return 32'((slew_offset >> 32) & 64'hFFFF);
        8'h3C: return 32'(slew_rate);
        8'h44: return {29'd0, pps, slew_busy(), valid};
        8'h48: return remain_word();
        8'h50: return 32'(pps_enable);
        8'h54: return 32'(pps_width);
        8'h58: return residual;
        8'h5C: return 32'(hold_pps_sec);
        8'h60: return 32'(hold_pps_sec >> 32);
        8'h64: return pps_count;
        8'h68: return pps_skipped;
        default: return 0;
      endcase
      4'h2, 4'h3, 4'h4: return stub_word[addr[11:8]-2][offset[6:2]];
      default: return 0;
    endcase
  endfunction

  // Residual of an edge at the given time
  function int unsigned edge_residual(longint unsigned value);
    if ((value >> 32) >= 16) return 20'hF_FFFF;
    return int'((((value >> 32) & 15) << 16) | ((value >> 16) & 16'hFFFF));
  endfunction

  // Advance one cycle with the inputs held in it
  function void tick(tod_inputs_t in);
    bit first;
    bit write_done;
    bit read_first;
    bit [11:0] addr;
    bit [7:0] offset;
    bit [31:0] data;
    bit signed [71:0] amount;
    bit signed [71:0] size;
    bit signed [71:0] remain_next;
    longint unsigned addend_next;
    longint signed addend_sum;
    longint unsigned second_wide;
    longint unsigned value;
    longint signed signed_value;
    longint unsigned sec_next;
    bit carry;
    bit jump;
    bit edge_next;
    bit done_now;
    bit [IRQ_W-1:0] events;
    bit take_set;
    bit take_step;
    bit take_servo;
    bit [IRQ_W-1:0] clear;
    bit apply_set = pending_set;

    if (!in.rst_n) begin
      reset();
      if (in.psel && !in.penable) begin
        setup_addr  = {in.paddr[11:2], 2'b00};
        setup_write = in.pwrite;
      end
      return;
    end

    // Decode the APB transfer of this cycle
    first = in.psel && in.penable && !read_wait;
    addr = setup_addr;
    offset = addr[7:0];
    data = in.pwdata;
    write_done = first && setup_write && !refused(1, addr, data, in.pstrb, in.step_valid);
    read_first = first && !setup_write;
    if (read_first) begin
      read_error = refused(0, addr, data, in.pstrb, in.step_valid);
      read_data  = read_error ? 0 : read_value(addr);
    end else begin
      read_error = 0;
      read_data  = 0;
    end
    read_wait = read_first;
    if (in.psel && !in.penable) begin
      setup_addr  = {in.paddr[11:2], 2'b00};
      setup_write = in.pwrite;
    end

    // Slew amount of this cycle
    amount = 0;
    done_now = 0;
    remain_next = remain;
    if (remain != 0) begin
      size = remain < 0 ? -remain : remain;
      if (size <= 72'(slew_rate)) begin
        amount = remain;
        remain_next = 0;
        done_now = 1;
      end else begin
        amount = remain < 0 ? -72'sd1 * 72'(slew_rate) : 72'(slew_rate);
        remain_next = remain - amount;
      end
    end
    addend_sum = longint'(increment()) + longint'(rate) +
        (in.servo_rate_enable ? longint'(in.servo_rate) : 0) + longint'(amount);
    addend_next = addend_sum < 0 ? 0 : addend_sum;

    // Time of day of the next cycle
    second_wide = second << 32;
    value = subsec + addend;
    carry = value >= second_wide;
    jump = pending_set || pending_step || pending_servo;
    sec_next = sec;
    if (carry) begin
      value -= second_wide;
      sec_next += 1;
    end
    if (pending_set) begin
      sec_next = pending_sec;
      value = (pending_ns << 32) | (pending_frac << 16);
    end else begin
      if (pending_servo) begin
        signed_value = longint'(value) + (pending_offset <<< 16);
        if (signed_value < 0) begin
          signed_value += longint'(second_wide);
          sec_next -= 1;
        end else if (signed_value >= longint'(second_wide)) begin
          signed_value -= longint'(second_wide);
          sec_next += 1;
        end
        value = signed_value;
      end
      if (pending_step) begin
        value += (pending_ns << 32) | (pending_frac << 16);
        sec_next += pending_sec;
        if (value >= second_wide) begin
          value -= second_wide;
          sec_next += 1;
        end
      end
    end
    sec_next &= SEC_MASK;

    // PPS of the next cycle
    edge_next = carry && !jump && pps_enable && !pps;
    if (pps_edge) pps_count++;
    if (pps_skip && pps_skipped != 16'hFFFF) pps_skipped++;
    pps_skip = carry && !jump && pps_enable && pps;

    // Holding registers
    if (read_first && !read_error) begin
      if (addr == 12'h110) begin
        hold_sec  = sec;
        hold_frac = frac();
      end
      if (addr == 12'h158) hold_pps_sec = pps_sec;
    end

    // Commits and steps of this cycle, applied in the next
    take_set = write_done && addr == 12'h130 && data[1:0] == 2'b01;
    take_step = write_done && addr == 12'h130 && data[1:0] == 2'b10;
    take_servo = in.step_valid && !take_set;
    pending_set = take_set;
    pending_step = take_step;
    pending_servo = take_servo;
    pending_ns = shadow_ns;
    pending_frac = shadow_frac;
    pending_offset = in.step_offset;
    pending_sec = 0;
    if (take_set) pending_sec = shadow_sec;
    if (take_step) pending_sec = shadow_sec[47] ? shadow_sec | 64'hFFFF_0000_0000_0000 : shadow_sec;

    // Register writes
    if (write_done) begin
      case (addr[11:8])
        4'h0: begin
          if (offset == 8'h08) scratch = data;
          if (offset == 8'h14) int_enable = data[IRQ_W-1:0];
        end
        4'h1:
        case (offset)
          8'h00: incr_ns = data[3:0];
          8'h04: incr_frac = data;
          8'h08: rate = data;
          8'h0C: second = data[29:0];
          8'h20: shadow_ns = data[29:0];
          8'h24: shadow_sec = (shadow_sec & 64'hFFFF_0000_0000) | data;
          8'h28: shadow_sec = (shadow_sec & 64'hFFFF_FFFF) | (longint'(data[15:0]) << 32);
          8'h2C: shadow_frac = data[15:0];
          8'h34:
          slew_offset = longint'({slew_offset[47:32], data, 16'h0000}) >>> 16;
          8'h38:
          slew_offset = longint'({data[15:0], slew_offset[31:0], 16'h0000}) >>> 16;
          8'h3C: slew_rate = data;
          8'h40: begin
            if (data[1:0] == 2'b01) begin
              remain_next = 72'(slew_offset) <<< 16;
              if (slew_offset == 0) done_now = 1;
            end
            if (data[1:0] == 2'b10) begin
              remain_next = 0;
              done_now = 0;
            end
          end
          8'h50: pps_enable = data[0];
          8'h54: pps_width = data;
          default: ;
        endcase
        default: stub_word[addr[11:8]-2][offset[6:2]] = data;
      endcase
    end

    // Interrupt status of the next cycle
    events = in.events;
    events[IRQ_PPS_OUT] = pps_edge;
    events[IRQ_SLEW_DONE] = done_now;
    clear = 0;
    if (write_done && addr == 12'h010) clear = data[IRQ_W-1:0];
    int_status = (int_status & ~clear) | events;
    slew_done = done_now;

    // Commit the next state
    if (edge_next) begin
      pps = 1;
      pps_remain = pps_width - 1;
      residual = edge_residual(value);
      pps_sec = sec_next;
    end else if (pps) begin
      if (pps_remain == 0) pps = 0;
      else pps_remain--;
    end
    pps_edge = edge_next;
    if (apply_set) valid = 1;
    sec = sec_next;
    subsec = value;
    addend = addend_next;
    remain = remain_next;
  endfunction

endclass
