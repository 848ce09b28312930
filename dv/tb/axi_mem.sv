// AXI4 subordinate memory with random latency, backpressure and error injection

module axi_mem #(
    parameter int ID_W   = 5,
    parameter int ADDR_W = 40
) (
    input  logic              clk,
    input  logic              rst_n,
    // write address
    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awvalid,
    output logic              awready,
    // write data
    input  logic [     511:0] wdata,
    input  logic [      63:0] wstrb,
    input  logic              wlast,
    input  logic              wvalid,
    output logic              wready,
    // write response
    output logic [  ID_W-1:0] bid,
    output logic [       1:0] bresp,
    output logic              bvalid,
    input  logic              bready,
    // read address
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arvalid,
    output logic              arready,
    // read data
    output logic [  ID_W-1:0] rid,
    output logic [     511:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready
);

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam logic [511:0] ERROR_FILL = {16{32'hDEADBEEF}};

  typedef struct {
    int unsigned     serial;
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     next_beat;
    longint unsigned due;
    logic [1:0]      resp[16];
    bit              held;
    bit              released;
    longint unsigned hold_key;
  } read_burst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beats_done;
    logic [1:0]      resp;
    logic [63:0]     strb[16];
  } write_burst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned due;
    bit              held;
    longint unsigned hold_key;
    int unsigned     released;
  } write_resp_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } write_beat_t;

  typedef struct {
    longint unsigned base;
    longint unsigned limit;
  } range_t;

  typedef struct {
    longint unsigned base;
    longint unsigned limit;
    int unsigned     nth;
    int unsigned     beat;
    logic [1:0]      kind;
    int unsigned     seen;
  } burst_error_t;

  // storage and error arming
  logic [511:0] beats[longint unsigned];
  logic [1:0] read_error_at[longint unsigned];
  logic [1:0] write_error_at[longint unsigned];
  int unsigned read_error_nth;
  logic [1:0] read_error_nth_kind;
  burst_error_t burst_errors[$];
  int unsigned burst_errors_fired;

  // write monitor
  range_t write_regions[$];
  range_t rewrite_allowed[$];
  logic [63:0] written_since_reset[longint unsigned];
  bit regions_armed;
  int unsigned region_errors;
  int unsigned rewrite_errors;

  // Held ranges: a burst that touches an active range gets no read data or write response until
  // the range is released
  range_t holds[$];
  int unsigned release_serial;
  longint unsigned hold_delivered[longint unsigned];
  longint unsigned presented_key;
  bit presented_released;

  // bytes stored by write bursts that answered OKAY
  logic [63:0] good_since_reset[longint unsigned];

  // knobs
  int unsigned read_latency_mean;
  int unsigned write_latency_mean;
  int unsigned ready_percent;
  int unsigned valid_percent;
  // share of successful read beats and write responses answered EXOKAY in place of OKAY
  int unsigned exokay_percent;

  // Stalls: no AR, AW or W handshake and no R beat or B response before the cycle given
  longint unsigned ar_stall_until;
  longint unsigned aw_stall_until;
  longint unsigned w_stall_until;
  longint unsigned r_stall_until;
  longint unsigned b_stall_until;
  // mean cycles between random stalls of one channel, 0 for none
  int unsigned stall_gap;

  // Periodic patterns on AR, AW, W ready and R, B valid (index as in PATTERN_NAMES): HIGH cycles
  // let through, then LOW cycles held off, from the cycle after the pattern is set. LOW 0 is off.
  localparam string PATTERN_NAMES[5] = '{"ar", "aw", "w", "r", "b"};
  int unsigned pattern_high[5];
  int unsigned pattern_low[5];
  longint unsigned pattern_start[5];

  // Ready waits: an AR or AW, or the first W beat of a burst, sees its ready only once it has
  // been presented for this many cycles (0 for none)
  int unsigned ar_first_wait;
  int unsigned aw_first_wait;
  int unsigned w_first_wait;
  int unsigned ar_waited;
  int unsigned aw_waited;
  int unsigned w_waited;
  int unsigned w_burst_beats;

  // open transactions
  read_burst_t read_q[$];
  write_burst_t write_q[$];
  write_beat_t wbeat_q[$];
  write_resp_t bresp_q[$];
  int unsigned current_read;
  bit read_presented;

  longint unsigned cycle;
  int unsigned read_bursts_seen;
  int unsigned serial_next;
  int unsigned read_beats_total;
  int unsigned write_beats_total;
  int unsigned write_bursts_seen;
  int unsigned error_responses;

  initial begin
    read_latency_mean = 300;
    write_latency_mean = 100;
    ready_percent = 70;
    valid_percent = 80;
    exokay_percent = 0;
    void'($value$plusargs("MEM_RD_LAT=%d", read_latency_mean));
    void'($value$plusargs("MEM_WR_LAT=%d", write_latency_mean));
    void'($value$plusargs("MEM_READY_PCT=%d", ready_percent));
    void'($value$plusargs("MEM_VALID_PCT=%d", valid_percent));
    void'($value$plusargs("MEM_EXOKAY_PCT=%d", exokay_percent));
    stall_gap = 0;
    void'($value$plusargs("MEM_STALL_GAP=%d", stall_gap));
    read_error_nth = 0;
    cycle = 0;
    foreach (pattern_low[i]) begin
      pattern_high[i] = 1;
      pattern_low[i] = 0;
      pattern_start[i] = 0;
    end
    ar_first_wait = 0;
    aw_first_wait = 0;
    w_first_wait = 0;
    ar_waited = 0;
    aw_waited = 0;
    w_waited = 0;
    w_burst_beats = 0;
    ar_stall_until = 0;
    aw_stall_until = 0;
    w_stall_until = 0;
    r_stall_until = 0;
    b_stall_until = 0;
    read_bursts_seen = 0;
    serial_next = 0;
    read_beats_total = 0;
    write_beats_total = 0;
    write_bursts_seen = 0;
    error_responses = 0;
    burst_errors_fired = 0;
    read_presented = 0;
    regions_armed = 0;
    region_errors = 0;
    rewrite_errors = 0;
    release_serial = 0;
    presented_released = 0;
  end

  // Content access for the harness

  function automatic void load_beat(longint unsigned addr, logic [511:0] data);
    beats[addr>>6] = data;
  endfunction

  function automatic logic [511:0] peek_beat(longint unsigned addr);
    if (beats.exists(addr >> 6)) return beats[addr>>6];
    return '0;
  endfunction

  // A kind of 0 disarms the beat
  function automatic void arm_read_error(longint unsigned addr, logic [1:0] kind);
    if (kind == RESP_OKAY) read_error_at.delete(addr >> 6);
    else read_error_at[addr>>6] = kind;
  endfunction

  function automatic void arm_write_error(longint unsigned addr, logic [1:0] kind);
    if (kind == RESP_OKAY) write_error_at.delete(addr >> 6);
    else write_error_at[addr>>6] = kind;
  endfunction

  // The nth read burst that starts inside [base, limit] answers kind on one beat. A burst
  // shorter than the beat number takes the error on its last beat.
  function automatic void arm_read_error_burst(longint unsigned base, longint unsigned limit, int unsigned nth,
                                               int unsigned beat, logic [1:0] kind);
    burst_error_t e;
    e.base = base;
    e.limit = limit;
    e.nth = nth;
    e.beat = beat;
    e.kind = kind;
    e.seen = 0;
    burst_errors.push_back(e);
  endfunction

  function automatic void set_latency(int unsigned read_mean, int unsigned write_mean);
    read_latency_mean  = read_mean;
    write_latency_mean = write_mean;
  endfunction

  function automatic void set_handshake(int unsigned ready, int unsigned valid);
    ready_percent = ready;
    valid_percent = valid;
  endfunction

  // Channels named in the string (ar, aw, w, r, b, separated by commas) stall for the given cycles
  function automatic bit stall(string channels, int unsigned cycles);
    string name;
    int start = 0;
    for (int i = 0; i <= channels.len(); i++) begin
      if (i < channels.len() && channels[i] != ",") continue;
      name = channels.substr(start, i - 1);
      start = i + 1;
      case (name)
        "ar": ar_stall_until = cycle + cycles;
        "aw": aw_stall_until = cycle + cycles;
        "w": w_stall_until = cycle + cycles;
        "r": r_stall_until = cycle + cycles;
        "b": b_stall_until = cycle + cycles;
        default: return 0;
      endcase
    end
    return 1;
  endfunction

  function automatic bit set_pattern(string channel, int unsigned high, int unsigned low);
    foreach (PATTERN_NAMES[i])
      if (PATTERN_NAMES[i] == channel) begin
        pattern_high[i] = high;
        pattern_low[i] = low;
        pattern_start[i] = cycle + 1;
        return 1;
      end
    return 0;
  endfunction

  function automatic bit set_first_wait(string channel, int unsigned cycles);
    case (channel)
      "ar": ar_first_wait = cycles;
      "aw": aw_first_wait = cycles;
      "w": w_first_wait = cycles;
      default: return 0;
    endcase
    return 1;
  endfunction

  // Whether the pattern of a channel lets it through in the given cycle
  function automatic bit pattern_open(int channel, longint unsigned at);
    if (pattern_low[channel] == 0 || at < pattern_start[channel]) return 1;
    return (at - pattern_start[channel]) % (pattern_high[channel] + pattern_low[channel]) < pattern_high[channel];
  endfunction

  function automatic void arm_read_error_nth(int unsigned nth, logic [1:0] kind);
    read_error_nth = nth;
    read_error_nth_kind = kind;
  endfunction

  function automatic void add_write_region(longint unsigned base, longint unsigned limit);
    range_t r;
    r.base  = base;
    r.limit = limit;
    write_regions.push_back(r);
    regions_armed = 1;
  endfunction

  // Completion rings wrap, so their entries may be written again.
  function automatic void allow_rewrite(longint unsigned base, longint unsigned limit);
    range_t r;
    r.base  = base;
    r.limit = limit;
    rewrite_allowed.push_back(r);
  endfunction

  // Output bytes are written at most once between resets
  function automatic void check_rewrite(longint unsigned addr, logic [63:0] strb);
    logic [63:0] again;
    if (!written_since_reset.exists(addr >> 6)) written_since_reset[addr>>6] = '0;
    again = written_since_reset[addr>>6] & strb;
    written_since_reset[addr>>6] |= strb;
    if (again == 0) return;
    foreach (rewrite_allowed[i])
      if (addr + 63 >= rewrite_allowed[i].base && addr <= rewrite_allowed[i].limit) return;
    rewrite_errors++;
    if (rewrite_errors <= 20)
      $display("ERROR axi_mem: bytes of beat %010h written twice (mask %016h)", addr, again);
  endfunction

  function automatic void arm_hold(longint unsigned base, longint unsigned limit);
    range_t r;
    r.base  = base;
    r.limit = limit;
    holds.push_back(r);
    hold_delivered.delete(base);
  endfunction

  function automatic bit hold_key_of(longint unsigned first, longint unsigned last, output longint unsigned key);
    foreach (holds[i])
      if (first <= holds[i].limit && last >= holds[i].base) begin
        key = holds[i].base;
        return 1;
      end
    return 0;
  endfunction

  // Open transactions held by the range that starts at base
  function automatic int unsigned held_count(longint unsigned base);
    int unsigned n = 0;
    foreach (read_q[i]) if (read_q[i].held && read_q[i].hold_key == base) n++;
    foreach (bresp_q[i]) if (bresp_q[i].held && bresp_q[i].hold_key == base) n++;
    return n;
  endfunction

  // Released reads of the range whose last beat has not been sent
  function automatic int unsigned released_open(longint unsigned base);
    int unsigned n = 0;
    foreach (read_q[i]) if (read_q[i].released && read_q[i].hold_key == base) n++;
    return n;
  endfunction

  // Released write responses go out first, in release order, on the next free cycle of B
  function automatic void release_hold(longint unsigned base);
    foreach (holds[i])
      if (holds[i].base == base) begin
        holds.delete(i);
        break;
      end
    release_serial++;
    foreach (read_q[i])
      if (read_q[i].held && read_q[i].hold_key == base) begin
        read_q[i].held = 0;
        read_q[i].released = 1;
        read_q[i].due  = cycle;
      end
    foreach (bresp_q[i])
      if (bresp_q[i].held && bresp_q[i].hold_key == base) begin
        bresp_q[i].held = 0;
        bresp_q[i].due = cycle;
        bresp_q[i].released = release_serial;
      end
  endfunction

  // A read released by release_first is presented at the next edge, ahead of every other read
  // and whatever the valid percentage, so that a case can aim a register write at its first beat.
  // The edge at which that beat is taken is kept in first_taken.
  bit first_armed = 0;
  longint unsigned first_key;
  bit first_sent = 0;
  int unsigned first_serial;
  longint unsigned first_taken = 0;

  function automatic void release_first(longint unsigned base);
    release_hold(base);
    first_armed = 1;
    first_key = base;
    first_sent = 0;
    first_taken = 0;
  endfunction

  function automatic logic [63:0] good_mask(longint unsigned addr);
    return good_since_reset.exists(addr >> 6) ? good_since_reset[addr>>6] : '0;
  endfunction

  function automatic bit idle();
    return read_q.size() == 0 && write_q.size() == 0 && wbeat_q.size() == 0 &&
        bresp_q.size() == 0 && !awvalid && !wvalid && !arvalid;
  endfunction

  function automatic string summary();
    return $sformatf("%0d read bursts (%0d beats), %0d write bursts (%0d beats), %0d error responses",
                     read_bursts_seen, read_beats_total, write_bursts_seen, write_beats_total, error_responses);
  endfunction

  function automatic int unsigned draw_latency(int unsigned mean);
    if (mean == 0) return 0;
    return $urandom_range(2 * mean, 0);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  // Every byte written with its strobe set must fall in a declared region
  function automatic void check_region(longint unsigned addr, logic [63:0] strb);
    bit inside_any;
    if (!regions_armed) return;
    for (int b = 0; b < 64; b++) begin
      if (strb[b]) begin
        inside_any = 0;
        foreach (write_regions[i]) begin
          if (addr + b >= write_regions[i].base && addr + b <= write_regions[i].limit) inside_any = 1;
        end
        if (!inside_any) begin
          region_errors++;
          if (region_errors <= 20)
            $display("ERROR axi_mem: write outside the allowed regions at %010h (byte %0d)", addr + b, b);
          return;
        end
      end
    end
  endfunction

  // Beats pair with bursts in AW order; the oldest burst takes the next beat.
  function automatic void apply_write_beat(write_beat_t beat);
    longint unsigned addr;
    logic [511:0] old;
    addr = write_q[0].addr + 64 * write_q[0].beats_done;
    check_region(addr, beat.strb);
    check_rewrite(addr, beat.strb);
    if (write_error_at.exists(addr >> 6)) begin
      if (write_q[0].resp == RESP_OKAY) write_q[0].resp = write_error_at[addr>>6];
    end else begin
      old = peek_beat(addr);
      for (int b = 0; b < 64; b++) if (beat.strb[b]) old[8*b+:8] = beat.data[8*b+:8];
      beats[addr>>6] = old;
    end
    write_q[0].strb[write_q[0].beats_done] = beat.strb;
    write_q[0].beats_done++;
    write_beats_total++;
  endfunction

  // Bursts that share an ID must keep their order, so only the oldest of an ID is eligible.
  function automatic bit first_of_id(logic [ID_W-1:0] id, int upto);
    for (int i = 0; i < upto; i++) if (read_q[i].id == id) return 0;
    return 1;
  endfunction

  function automatic bit first_bresp_of_id(logic [ID_W-1:0] id, int upto);
    for (int i = 0; i < upto; i++) if (bresp_q[i].id == id) return 0;
    return 1;
  endfunction

  function automatic int find_read(int unsigned serial);
    foreach (read_q[i]) if (read_q[i].serial == serial) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // Open transactions are dropped on reset, the content stays.
      read_q.delete();
      written_since_reset.delete();
      good_since_reset.delete();
      write_q.delete();
      wbeat_q.delete();
      bresp_q.delete();
      read_presented = 0;
      ar_waited = 0;
      aw_waited = 0;
      w_waited = 0;
      w_burst_beats = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
    end else begin
      // read address
      if (arvalid && arready) begin
        automatic read_burst_t rb;
        rb.serial = serial_next++;
        rb.id = arid;
        rb.addr = araddr;
        rb.len = arlen;
        rb.next_beat = 0;
        rb.due = cycle + draw_latency(read_latency_mean);
        read_bursts_seen++;
        rb.held = hold_key_of(araddr, araddr + 64 * (longint'(arlen) + 1) - 1, rb.hold_key);
        rb.released = 0;
        for (int k = 0; k < 16; k++) begin
          automatic longint unsigned beat_addr = araddr + 64 * k;
          rb.resp[k] = RESP_OKAY;
          if (k <= arlen && read_error_at.exists(beat_addr >> 6)) rb.resp[k] = read_error_at[beat_addr>>6];
        end
        if (read_error_nth != 0 && read_bursts_seen == read_error_nth) rb.resp[0] = read_error_nth_kind;
        foreach (burst_errors[e]) begin
          if (araddr >= burst_errors[e].base && araddr <= burst_errors[e].limit) begin
            burst_errors[e].seen++;
            if (burst_errors[e].seen == burst_errors[e].nth) begin
              automatic int unsigned k = (burst_errors[e].beat > arlen) ? arlen : burst_errors[e].beat;
              rb.resp[k] = burst_errors[e].kind;
              burst_errors_fired++;
              $display("NOTE axi_mem: read burst %0d of %010h..%010h answers %0d on beat %0d at %010h",
                       burst_errors[e].nth, burst_errors[e].base, burst_errors[e].limit, burst_errors[e].kind,
                       k, araddr + 64 * k);
            end
          end
        end
        read_q.push_back(rb);
      end

      // read data
      if (rvalid && rready) begin
        automatic int i = find_read(current_read);
        read_beats_total++;
        if (rresp[1]) error_responses++;
        read_q[i].next_beat++;
        if (read_q[i].next_beat > read_q[i].len) begin
          if (read_q[i].released) hold_delivered[read_q[i].hold_key] = cycle;
          read_q.delete(i);
        end
        read_presented = 0;
      end
      if (rvalid && rready && first_sent && current_read == first_serial && first_taken == 0) first_taken = cycle;
      if (!read_presented && first_armed && cycle >= r_stall_until)
        foreach (read_q[i])
          if (!read_presented && read_q[i].released && read_q[i].hold_key == first_key && read_q[i].due <= cycle &&
              first_of_id(read_q[i].id, i)) begin
            automatic int unsigned k = read_q[i].next_beat;
            current_read = read_q[i].serial;
            read_presented = 1;
            first_armed = 0;
            first_sent = 1;
            first_serial = read_q[i].serial;
            rid   <= read_q[i].id;
            rresp <= (read_q[i].resp[k] == RESP_OKAY && chance(exokay_percent)) ? RESP_EXOKAY : read_q[i].resp[k];
            rlast <= (k == read_q[i].len);
            rdata <= (read_q[i].resp[k] == RESP_OKAY) ? peek_beat(read_q[i].addr + 64 * k) : ERROR_FILL;
          end
      if (!read_presented) begin
        automatic int eligible[$];
        foreach (read_q[i])
          if (!read_q[i].held && read_q[i].due <= cycle && first_of_id(read_q[i].id, i)) eligible.push_back(i);
        if (eligible.size() != 0 && chance(valid_percent) && cycle >= r_stall_until && pattern_open(3, cycle + 1)) begin
          automatic int i = eligible[$urandom_range(eligible.size() - 1, 0)];
          automatic int unsigned k = read_q[i].next_beat;
          current_read = read_q[i].serial;
          read_presented = 1;
          rid   <= read_q[i].id;
          rresp <= (read_q[i].resp[k] == RESP_OKAY && chance(exokay_percent)) ? RESP_EXOKAY : read_q[i].resp[k];
          rlast <= (k == read_q[i].len);
          rdata <= (read_q[i].resp[k] == RESP_OKAY) ? peek_beat(read_q[i].addr + 64 * k) : ERROR_FILL;
        end
      end
      rvalid <= read_presented;

      // write address and data
      if (awvalid && awready) begin
        automatic write_burst_t wb;
        wb.id = awid;
        wb.addr = awaddr;
        wb.len = awlen;
        wb.beats_done = 0;
        wb.resp = RESP_OKAY;
        write_q.push_back(wb);
        write_bursts_seen++;
      end
      if (wvalid && wready) begin
        automatic write_beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        wbeat_q.push_back(beat);
      end
      while (write_q.size() != 0 && wbeat_q.size() != 0) begin
        apply_write_beat(wbeat_q.pop_front());
        if (write_q[0].beats_done > write_q[0].len) begin
          automatic write_resp_t wr;
          wr.id   = write_q[0].id;
          wr.resp = write_q[0].resp;
          wr.due  = cycle + draw_latency(write_latency_mean);
          wr.held = hold_key_of(write_q[0].addr, write_q[0].addr + 64 * (longint'(write_q[0].len) + 1) - 1,
                                wr.hold_key);
          wr.released = 0;
          bresp_q.push_back(wr);
          if (wr.resp == RESP_OKAY)
            for (int k = 0; k <= write_q[0].len; k++) begin
              automatic longint unsigned beat_index = (write_q[0].addr >> 6) + k;
              if (!good_since_reset.exists(beat_index)) good_since_reset[beat_index] = '0;
              good_since_reset[beat_index] |= write_q[0].strb[k];
            end
          void'(write_q.pop_front());
        end
      end

      // write response, out of order among those due
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        if (bresp[1]) error_responses++;
        if (presented_released && !hold_delivered.exists(presented_key)) hold_delivered[presented_key] = cycle;
      end
      if ((!bvalid || bready) && cycle >= b_stall_until && pattern_open(4, cycle + 1)) begin
        automatic int eligible[$];
        automatic int first_released = -1;
        foreach (bresp_q[i])
          if (!bresp_q[i].held && bresp_q[i].due <= cycle && first_bresp_of_id(bresp_q[i].id, i)) begin
            eligible.push_back(i);
            if (bresp_q[i].released != 0 &&
                (first_released < 0 || bresp_q[i].released < bresp_q[first_released].released))
              first_released = i;
          end
        if (first_released >= 0 || (eligible.size() != 0 && chance(valid_percent))) begin
          automatic int i = (first_released >= 0) ? first_released : eligible[$urandom_range(eligible.size() - 1, 0)];
          bid    <= bresp_q[i].id;
          bresp  <= (bresp_q[i].resp == RESP_OKAY && chance(exokay_percent)) ? RESP_EXOKAY : bresp_q[i].resp;
          bvalid <= 1'b1;
          presented_released = bresp_q[i].released != 0;
          presented_key = bresp_q[i].hold_key;
          bresp_q.delete(i);
        end
      end

      // Random stalls of up to 1,000 cycles, each on one channel, never shortening a stall in progress
      if (stall_gap != 0 && $urandom_range(stall_gap - 1, 0) == 0) begin
        automatic longint unsigned stall_end = cycle + $urandom_range(1000, 1);
        case ($urandom_range(4, 0))
          0: if (stall_end > ar_stall_until) ar_stall_until = stall_end;
          1: if (stall_end > aw_stall_until) aw_stall_until = stall_end;
          2: if (stall_end > w_stall_until) w_stall_until = stall_end;
          3: if (stall_end > r_stall_until) r_stall_until = stall_end;
          default: if (stall_end > b_stall_until) b_stall_until = stall_end;
        endcase
      end

      // Cycles each request has waited for its ready, the W wait counted on a burst's first beat only
      if (wvalid && wready) w_burst_beats = wlast ? 0 : w_burst_beats + 1;
      ar_waited = (arvalid && !arready) ? ar_waited + 1 : 0;
      aw_waited = (awvalid && !awready) ? aw_waited + 1 : 0;
      w_waited  = (wvalid && !wready && w_burst_beats == 0) ? w_waited + 1 : 0;

      // Ready gaps are drawn fresh every cycle; W is buffered ahead of AW up to 64 beats.
      awready <= chance(ready_percent) && cycle + 1 >= aw_stall_until && pattern_open(1, cycle + 1) &&
          aw_waited >= aw_first_wait;
      arready <= chance(ready_percent) && cycle + 1 >= ar_stall_until && pattern_open(0, cycle + 1) &&
          ar_waited >= ar_first_wait;
      wready  <= chance(ready_percent) && (wbeat_q.size() < 64) && cycle + 1 >= w_stall_until &&
          pattern_open(2, cycle + 1) && (w_burst_beats != 0 || w_waited >= w_first_wait);
    end
  end

endmodule
