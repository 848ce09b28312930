// Host actions timed against the block, included in tb_top

  // Edges as first seen by a monitor, so a register takes effect one cycle before its bvalid is seen
  logic [11:0] race_aw_addr;
  longint unsigned race_write_seen = 0;
  longint unsigned doorbell_edge[8];
  longint unsigned irq_rise[8];
  logic [7:0] irq_q = '0;
  logic race_bvalid_q = 1'b0;

  // Descriptor beats by ring address, IQ bytes requested per job, reads open per ID
  logic [511:0] race_desc[longint unsigned];
  longint unsigned race_iq_bytes[longint unsigned];
  longint unsigned race_read_addr[32];
  bit race_read_open[32];

  // Port events of each job by ring address: first error read beat, first error write response,
  // first IQ read of each tile (keyed ring address << 8 | tile), write bursts issued
  longint unsigned race_rderr_at[longint unsigned];
  longint unsigned race_wrerr_at[longint unsigned];
  longint unsigned race_tile_at[longint unsigned];
  int unsigned race_writes[longint unsigned];
  bit race_frozen[longint unsigned];
  longint unsigned race_written_at[longint unsigned];

  // Edge at which each descriptor read was first presented, by ring address, and the edge the
  // last write_at_beat write took effect
  longint unsigned desc_ar_at[longint unsigned];
  longint unsigned beat_write_applied = 0;

  // First descriptor and H reads of each cell since its last doorbell
  longint unsigned desc_read_at[8];
  longint unsigned h_read_at[8];

  // Write latency of the host in fixed timing, from the call to the seen edge
  longint unsigned race_write_latency = 0;
  longint unsigned race_delay[8][3];

  // Kill latency of an abort (*Delos-MIMO interface*, Abort): cycles from the edge that
  // applies the CTRL write to the last edge at which a read or write burst of a killed job may
  // still be presented. Every CTRL write with the abort bit sets the limit of each open job of
  // its cell, by ring address, unless an earlier abort set one.
  localparam longint unsigned KILL_LATENCY = 18;
  longint unsigned race_kill_latency = KILL_LATENCY;
  longint unsigned race_kill_limit[longint unsigned];
  longint unsigned race_kill_set[longint unsigned];
  logic [31:0] race_w_data;
  logic [3:0] race_w_strb;

  // Edge at which the AR and AW on the port were first presented, as first seen
  longint unsigned race_ar_since = 0;
  longint unsigned race_aw_since = 0;
  bit race_ar_waiting = 0;
  bit race_aw_waiting = 0;

  always @(posedge clk) begin
    irq_q <= irq;
    race_bvalid_q <= s_axil_bvalid;
    race_ar_waiting <= m_axi_arvalid && !m_axi_arready;
    race_aw_waiting <= m_axi_awvalid && !m_axi_awready;
    if (m_axi_arvalid && !race_ar_waiting) race_ar_since <= cycle;
    if (m_axi_awvalid && !race_aw_waiting) race_aw_since <= cycle;
    if (!rst_n) begin
      foreach (race_read_open[i]) race_read_open[i] <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) race_aw_addr <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) begin
        race_w_data <= s_axil_wdata;
        race_w_strb <= s_axil_wstrb;
      end
      if (s_axil_bvalid && !race_bvalid_q) begin
        race_write_seen <= cycle;
        if (race_aw_addr >= 12'h100 && race_aw_addr < 12'h500 && race_aw_addr[6:0] == 7'h00 &&
            race_w_strb == 4'hF && race_w_data[2]) begin
          automatic int limited = 0;
          foreach (jobs[i])
            if (jobs[i].cell_index == (race_aw_addr - 12'h100) >> 7 && !jobs[i].closed &&
                !race_kill_limit.exists(jobs[i].ring_addr)) begin
              race_kill_limit[jobs[i].ring_addr] = cycle + race_kill_latency;
              race_kill_set[jobs[i].ring_addr] = cycle;
              limited++;
            end
          $display("NOTE %s: abort of cell %0d seen at cycle %0d, kill latency checked on %0d open jobs", case_name,
                   (race_aw_addr - 12'h100) >> 7, cycle, limited);
        end
        if (race_aw_addr >= 12'h100 && race_aw_addr < 12'h500 && race_aw_addr[6:0] == 7'h2C) begin
          doorbell_edge[(race_aw_addr-12'h100)>>7] <= cycle;
          desc_read_at[(race_aw_addr-12'h100)>>7] <= 0;
          h_read_at[(race_aw_addr-12'h100)>>7] <= 0;
        end
      end
      for (int c = 0; c < 8; c++) if (irq[c] && !irq_q[c]) irq_rise[c] <= cycle;
      if (m_axi_arvalid && m_axi_arready) begin
        race_check_kill(find_owner(0, m_axi_araddr, m_axi_arlen), race_ar_waiting ? race_ar_since : cycle, "read");
        race_read_addr[m_axi_arid] <= m_axi_araddr;
        race_read_open[m_axi_arid] <= 1;
        foreach (jobs[i]) begin
          if (!jobs[i].closed && inside_span(m_axi_araddr, m_axi_araddr + (longint'(m_axi_arlen) + 1) * 64 - 1,
                                             jobs[i].in_base[0], jobs[i].in_len[0])) begin
            automatic longint unsigned key = jobs[i].ring_addr << 8 |
                                              (m_axi_araddr - jobs[i].in_base[0]) / tile_span(jobs[i].ring_addr);
            race_iq_bytes[jobs[i].ring_addr] += (longint'(m_axi_arlen) + 1) * 64;
            if (!race_tile_at.exists(key)) race_tile_at[key] = cycle;
          end
          if (!jobs[i].closed && h_read_at[jobs[i].cell_index] == 0 &&
              inside_span(m_axi_araddr, m_axi_araddr, jobs[i].in_base[1], jobs[i].in_len[1]))
            h_read_at[jobs[i].cell_index] <= cycle;
        end
        for (int c = 0; c < 8; c++)
          if (ring_set[c] && m_axi_araddr >= dring_base[c] && m_axi_araddr < dring_base[c] + 64 * dring_size[c])
            desc_ar_at[m_axi_araddr] = race_ar_waiting ? race_ar_since : cycle;
        for (int c = 0; c < 8; c++)
          if (ring_set[c] && desc_read_at[c] == 0 && m_axi_araddr >= dring_base[c] &&
              m_axi_araddr < dring_base[c] + 64 * dring_size[c])
            desc_read_at[c] <= cycle;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (read_owner[m_axi_rid].kind == OWNER_DESCRIPTOR && !m_axi_rresp[1]) begin
          automatic longint unsigned addr = read_owner[m_axi_rid].first;
          race_desc[addr] = m_axi_rdata;
          race_iq_bytes[addr] = 0;
          race_rderr_at.delete(addr);
          race_wrerr_at.delete(addr);
          race_writes.delete(addr);
          race_written_at.delete(addr);
          race_frozen.delete(addr);
          race_kill_limit.delete(addr);
          race_kill_set.delete(addr);
          for (longint unsigned t = 0; t < 256; t++) race_tile_at.delete(addr << 8 | t);
        end
        if (m_axi_rresp[1] && read_owner[m_axi_rid].job >= 0 && read_owner[m_axi_rid].job < jobs.size() &&
            !race_rderr_at.exists(jobs[read_owner[m_axi_rid].job].ring_addr))
          race_rderr_at[jobs[read_owner[m_axi_rid].job].ring_addr] = cycle;
        if (m_axi_rlast) race_read_open[m_axi_rid] <= 0;
      end

    end
  end

  function automatic longint unsigned ring_entry(int cell_index, int unsigned index);
    return dring_base[cell_index] + 64 * (index % dring_size[cell_index]);
  endfunction

  function automatic int job_at(int cell_index, longint unsigned ring_addr);
    for (int i = jobs.size() - 1; i >= 0; i--)
      if (jobs[i].cell_index == cell_index && jobs[i].ring_addr == ring_addr) return i;
    return -1;
  endfunction

  // A burst of a job killed by an abort must be presented within the kill latency
  function automatic void race_check_kill(owner_t o, longint unsigned presented, string kind);
    longint unsigned addr;
    if (o.job < 0 || o.job >= jobs.size()) return;
    addr = jobs[o.job].ring_addr;
    if (race_kill_limit.exists(addr) && presented > race_kill_limit[addr])
      error($sformatf("%s burst %010h..%010h of cell %0d tag %08h presented %0d cycles after its abort, above %0d",
                      kind, o.first, o.last, jobs[o.job].cell_index, jobs[o.job].tag,
                      presented - race_kill_set[addr], race_kill_limit[addr] - race_kill_set[addr]));
  endfunction

  // Write bursts and failed write responses of each job, called from the job tracking
  function automatic void race_note_write(owner_t o);
    longint unsigned addr;
    if (o.job < 0) return;
    race_check_kill(o, race_aw_waiting ? race_aw_since : cycle, "write");
    addr = jobs[o.job].ring_addr;
    if (!race_writes.exists(addr)) race_written_at[addr] = cycle;
    race_writes[addr] = race_writes.exists(addr) ? race_writes[addr] + 1 : 1;
    if (race_frozen.exists(addr))
      error($sformatf("write burst %010h..%010h of cell %0d tag %08h after its job was killed", o.first, o.last,
                      jobs[o.job].cell_index, jobs[o.job].tag));
  endfunction

  function automatic void race_note_write_error(owner_t o);
    if (o.job >= 0 && o.job < jobs.size() && !race_wrerr_at.exists(jobs[o.job].ring_addr))
      race_wrerr_at[jobs[o.job].ring_addr] = cycle;
  endfunction

  // IQ stride of one tile, padded to 1 KiB
  function automatic longint unsigned tile_span(longint unsigned ring_addr);
    logic [511:0] beat = race_desc[ring_addr];
    longint unsigned symbols = beat[64+:4];
    longint unsigned streams = beat[64+8+:6];
    return (symbols * 12 * ((streams <= 16) ? 64 : 128) + 1023) / 1024 * 1024;
  endfunction

  // IQ bytes of a job, symbols*12*re_stride per PRB
  function automatic longint unsigned iq_total(longint unsigned ring_addr);
    logic [511:0] beat = race_desc[ring_addr];
    longint unsigned prb_count = beat[32+16+:9];
    longint unsigned symbols = beat[64+:4];
    longint unsigned streams = beat[64+8+:6];
    return prb_count * symbols * 12 * ((streams <= 16) ? 64 : 128);
  endfunction

  function automatic bit fetch_open(longint unsigned addr);
    foreach (race_read_open[i]) if (race_read_open[i] && race_read_addr[i] == addr) return 1;
    return 0;
  endfunction

  // Job states: 0 not fetched, 1 fetched and no IQ read, 2 admitting, 3 every IQ byte requested,
  // 4 completed
  function automatic int job_state(int cell_index, longint unsigned ring_addr);
    int j = job_at(cell_index, ring_addr);
    longint unsigned got;
    if (j < 0) return 0;
    if (jobs[j].closed) return 4;
    got = race_iq_bytes.exists(ring_addr) ? race_iq_bytes[ring_addr] : 0;
    if (got == 0) return 1;
    return (got >= iq_total(ring_addr)) ? 3 : 2;
  endfunction

  // Job conditions as ring index and wanted state: 1 fetched, 2 admitting, 3 every IQ byte
  // requested, 4 completed, 5 fetch open, 6 fetched at least, 7 fetched and not completed,
  // 8 no write burst issued, 9 some write burst issued, 10 admitting or draining, 11 admitting or
  // draining while dl_las holds an RE at its input (of any job, so a case holds REs of one job only)
  localparam string STATE_NAMES[12] = '{"", "fetched", "admitting", "draining", "done", "fetch_open", "seen",
                                         "open", "unwritten", "written", "started", "holding"};
  bit las_holding = 0;
  int unsigned cond_index[$];
  int unsigned cond_state[$];

  function automatic bit cond_is(int cell_index, int unsigned index, int unsigned state);
    longint unsigned addr = ring_entry(cell_index, index);
    int now = job_state(cell_index, addr);
    int unsigned writes = race_writes.exists(addr) ? race_writes[addr] : 0;
    case (state)
      5: return fetch_open(addr);
      6: return now >= 1;
      7: return now >= 1 && now <= 3;
      8: return writes == 0;
      9: return writes != 0;
      10: return now == 2 || now == 3;
      11: return (now == 2 || now == 3) && las_holding;
      default: return now == state;
    endcase
  endfunction

  function automatic bit cond_holds(int cell_index, int k);
    return cond_is(cell_index, cond_index[k], cond_state[k]);
  endfunction

  // CELL:INDEX:STATE, or INDEX:STATE with the cell given
  function automatic bit parse_cond(string token, bit with_cell, output int cell_index, output int unsigned index,
                                    output int unsigned state);
    string parts[$];
    string part = "";
    longint unsigned value;
    for (int i = 0; i <= token.len(); i++)
      if (i == token.len() || token[i] == ":") begin
        parts.push_back(part);
        part = "";
      end else part = {part, string'(token[i])};
    if (parts.size() != (with_cell ? 3 : 2)) return 0;
    if (with_cell) begin
      if (!parse_number(parts[0], 0, value) || value >= 8) return 0;
      cell_index = int'(value);
    end
    if (!parse_number(parts[with_cell ? 1 : 0], 0, value)) return 0;
    index = int'(value);
    for (int s = 1; s < 12; s++)
      if (parts[parts.size()-1] == STATE_NAMES[s]) begin
        state = s;
        return 1;
      end
    return 0;
  endfunction

  function automatic string abort_state(int cell_index);
    string text = "";
    foreach (cond_index[k]) begin
      longint unsigned addr = ring_entry(cell_index, cond_index[k]);
      text = {text, $sformatf("%0sdescriptor %0d state %0d%0s", k ? ", " : "", cond_index[k],
                              job_state(cell_index, addr), fetch_open(addr) ? " fetch open" : "")};
    end
    return text;
  endfunction

  function automatic bit abort_ready(int cell_index);
    foreach (cond_index[k]) if (!cond_holds(cell_index, k)) return 0;
    return 1;
  endfunction

  task automatic timed_write(logic [11:0] addr, logic [31:0] data, output longint unsigned seen);
    bit fixed = u_host.fixed_timing;
    u_host.fixed_timing = 1;
    host_write(addr, data);
    u_host.fixed_timing = fixed;
    @(negedge clk);
    seen = race_write_seen;
  endtask

  task automatic timed_read(logic [11:0] addr, output logic [31:0] data);
    bit fixed = u_host.fixed_timing;
    u_host.fixed_timing = 1;
    host_read(addr, data);
    u_host.fixed_timing = fixed;
  endtask

  // Abort once every condition holds, then a doorbell in the next write the port takes
  task automatic abort_at(int cell_index, bit with_doorbell, int unsigned prod, int unsigned gap,
                          longint unsigned limit);
    longint unsigned start = cycle;
    longint unsigned abort_seen;
    longint unsigned doorbell_seen_at;
    string last = "";
    string now;
    while (!abort_ready(cell_index)) begin
      now = abort_state(cell_index);
      if (now != last) $display("NOTE %s: cycle %0d: %s", case_name, cycle, now);
      last = now;
      if (cycle - start > limit) begin
        error($sformatf("host.txt line %0d: abort state not reached in %0d cycles: %s", host_line, limit, now));
        break;
      end
      @(posedge clk);
    end
    now = abort_state(cell_index);
    timed_write(cell_reg(cell_index, 'h00), 32'h4, abort_seen);
    if (with_doorbell) timed_write(cell_reg(cell_index, 'h2C), prod, doorbell_seen_at);
    else doorbell_seen_at = abort_seen;
    $display("NOTE %s: abort at cycle %0d with %s, doorbell %0d cycles later", case_name, abort_seen, now,
             doorbell_seen_at - abort_seen);

    // The conditions must still hold one cycle after the abort took effect. A fetch that
    // returned in that cycle was still open at the abort, and a hold may already have been
    // dropped by the kill.
    foreach (cond_index[k])
      if (!cond_holds(cell_index, k) && cond_state[k] != 11 &&
          !(cond_state[k] == 5 && job_state(cell_index, ring_entry(cell_index, cond_index[k])) == 1))
        error($sformatf("host.txt line %0d: state left during the abort write: %s", host_line,
                        abort_state(cell_index)));
    if (doorbell_seen_at - abort_seen > gap)
      error($sformatf("host.txt line %0d: doorbell %0d cycles after the abort, more than %0d", host_line,
                      doorbell_seen_at - abort_seen, gap));
  endtask

  // W1C write of IRQ_STATUS[bit] aimed at the cycle of the event that sets it. Bits 1 and 2 count
  // from the doorbell this action writes, bit 0 from the write response of the next completion record.
  // The first call for a bit measures the event delay and the host write latency.
  task automatic w1c_race(int cell_index, int bit_index, int unsigned prod, bit calibrate, int offset);
    logic [11:0] status_addr = cell_reg(cell_index, 'h48);
    int unsigned first = completion_cycles[cell_index].size();
    longint unsigned ref_cycle;
    longint unsigned event_seen;
    longint unsigned target;
    longint unsigned write_seen;
    longint unsigned call;
    logic [31:0] value;
    bit want_set;
    bit rose;

    timed_write(cell_reg(cell_index, 'h2C), prod, write_seen);
    if (bit_index != 0) ref_cycle = doorbell_edge[cell_index];
    else begin
      while (completion_cycles[cell_index].size() <= first) @(posedge clk);
      ref_cycle = completion_cycles[cell_index][first];
    end

    if (calibrate) begin
      while (!(irq[cell_index] && irq_rise[cell_index] > ref_cycle)) begin
        @(posedge clk);
        if (cycle - ref_cycle > 200_000) begin
          error($sformatf("host.txt line %0d: irq %0d never rose", host_line, cell_index));
          return;
        end
      end
      @(negedge clk);
      race_delay[cell_index][bit_index] = irq_rise[cell_index] - ref_cycle;
      call = cycle;
      timed_write(status_addr, 32'(1) << bit_index, write_seen);
      race_write_latency = write_seen - call;
      $display("NOTE %s: bit %0d event seen %0d cycles after its reference, write seen %0d cycles after the call",
               case_name, bit_index, race_delay[cell_index][bit_index], race_write_latency);
      return;
    end

    // W1C seen one cycle before the irq rise means the same edge as the event
    event_seen = ref_cycle + race_delay[cell_index][bit_index];
    target = longint'(event_seen) - 1 + offset;
    if (race_write_latency == 0 || cycle + race_write_latency > target) begin
      error($sformatf("host.txt line %0d: W1C cannot be aimed at cycle %0d from cycle %0d", host_line, target,
                      cycle));
      return;
    end
    @(negedge clk);
    while (cycle + race_write_latency < target) @(negedge clk);
    timed_write(status_addr, 32'(1) << bit_index, write_seen);
    if (write_seen != target)
      error($sformatf("host.txt line %0d: W1C landed at cycle %0d, aimed at %0d", host_line, write_seen, target));
    while (cycle < event_seen + 8 || cycle < write_seen + 8) @(posedge clk);
    @(negedge clk);

    rose = irq_rise[cell_index] > ref_cycle;
    if (rose && irq_rise[cell_index] != event_seen)
      error($sformatf("host.txt line %0d: irq rose at %0d, the reference run put the event at %0d", host_line,
                      irq_rise[cell_index], event_seen));
    want_set = write_seen < event_seen;
    timed_read(status_addr, value);
    $display("NOTE %s: W1C of bit %0d %0d cycles from its event, bit reads %0d, irq %0s", case_name, bit_index,
             longint'(write_seen) + 1 - longint'(event_seen), value[bit_index], rose ? "rose" : "did not rise");
    if (value[bit_index] !== want_set)
      error($sformatf("host.txt line %0d: IRQ_STATUS[%0d] reads %0d after a W1C %0d cycles from its event",
                      host_line, bit_index, value[bit_index], longint'(write_seen) + 1 - longint'(event_seen)));
    if (bit_index == 2) begin
      timed_read(cell_reg(cell_index, 'h04), value);
      if (value[3] !== want_set)
        error($sformatf("host.txt line %0d: STATUS[3] reads %0d, IRQ_STATUS[2] should read %0d", host_line,
                        value[3], want_set));
    end
    if (want_set) timed_write(status_addr, 32'(1) << bit_index, write_seen);
  endtask

  // The first descriptor read and the first H read after the cell's last doorbell
  task automatic first_reads(int cell_index, longint unsigned limit);
    longint unsigned start = doorbell_edge[cell_index];
    while (h_read_at[cell_index] == 0) begin
      if (cycle - start > limit) begin
        error($sformatf("host.txt line %0d: no H read of cell %0d within %0d cycles of its doorbell", host_line,
                        cell_index, limit));
        return;
      end
      @(posedge clk);
    end
    if (h_read_at[cell_index] - start > limit)
      error($sformatf("host.txt line %0d: first H read of cell %0d %0d cycles after its doorbell, above %0d",
                      host_line, cell_index, h_read_at[cell_index] - start, limit));
    $display("NOTE %s: cell %0d descriptor read %0d and first H read %0d cycles after the doorbell", case_name,
             cell_index, desc_read_at[cell_index] - start, h_read_at[cell_index] - start);
  endtask

  // Doorbells in successive register writes, each at most GAP cycles after the one before
  task automatic doorbells(string tokens[$], int gap, output bit understood);
    longint unsigned cell_index, prod, seen, previous = 0;
    understood = 1;
    for (int i = 2; i + 1 < tokens.size(); i += 2)
      if (!parse_number(tokens[i], 0, cell_index) || cell_index >= 8 || !parse_number(tokens[i+1], 0, prod)) begin
        understood = 0;
        return;
      end
    for (int i = 2; i + 1 < tokens.size(); i += 2) begin
      void'(parse_number(tokens[i], 0, cell_index));
      void'(parse_number(tokens[i+1], 0, prod));
      timed_write(cell_reg(int'(cell_index), 'h2C), 32'(prod), seen);
      if (i > 2 && seen - previous > gap)
        error($sformatf("host.txt line %0d: doorbell of cell %0d %0d cycles after the one before, more than %0d",
                        host_line, cell_index, seen - previous, gap));
      previous = seen;
    end
  endtask

  // Deadlines set from the age a completion record reports in C3
  longint unsigned deadline_written[8];

  function automatic logic [255:0] record_at(int cell_index, int unsigned index);
    longint unsigned addr = {cring_base[cell_index][39:5], 5'd0} + 32 * (index % cring_size[cell_index]);
    logic [511:0] beat = u_mem.peek_beat(40'(addr & ~64'h3F));
    return beat[8*(addr%64)+:256];
  endfunction

  // The commonest age of the records, the smallest of equally common ones
  task automatic c3_deadline(int cell_index, int unsigned first, int unsigned last, longint delta);
    int unsigned seen[longint unsigned];
    longint unsigned commonest = 0;
    for (int unsigned index = first; index <= last; index++) begin
      logic [255:0] record = record_at(cell_index, index);
      longint unsigned age = record[96+:32];
      seen[age] = seen.exists(age) ? seen[age] + 1 : 1;
    end
    foreach (seen[age])
      if (!seen.exists(commonest) || seen[age] > seen[commonest]) commonest = age;
    deadline_written[cell_index] = longint'(commonest) + delta;
    host_write(cell_reg(cell_index, 'h1C), 32'(deadline_written[cell_index]));
  endtask

  // A job misses only when its age reached the deadline before the record was issued
  int unsigned deadline_hits[8];
  int unsigned deadline_late_by_one[8];
  int unsigned deadline_flags[8];

  task automatic deadline_check(int cell_index, int unsigned index);
    logic [255:0] record = record_at(cell_index, index);
    longint unsigned age = record[96+:32];
    longint unsigned deadline = deadline_written[cell_index];
    $display("NOTE %s: record %0d of cell %0d, age %0d, deadline %0d, miss flag %0d", case_name, index, cell_index,
             age, deadline, record[24]);
    if (record[24] !== (age > deadline))
      error($sformatf("host.txt line %0d: record %0d of cell %0d has miss flag %0d with age %0d and deadline %0d",
                      host_line, index, cell_index, record[24], age, deadline));
    if (age == deadline) deadline_hits[cell_index]++;
    if (age == deadline + 1) deadline_late_by_one[cell_index]++;
    if (record[24]) deadline_flags[cell_index]++;
  endtask

  // The runs must have met a deadline in the cycle of the issue and one cycle before it, and
  // CNT_DLMISS must count the flagged records
  task automatic deadline_summary(int cell_index);
    logic [31:0] misses;
    host_read(cell_reg(cell_index, 'h6C), misses);
    $display("NOTE %s: cell %0d, %0d records issued at their deadline, %0d one cycle after, %0d flagged",
             case_name, cell_index, deadline_hits[cell_index], deadline_late_by_one[cell_index],
             deadline_flags[cell_index]);
    if (deadline_hits[cell_index] == 0 || deadline_late_by_one[cell_index] == 0)
      error($sformatf("host.txt line %0d: cell %0d issued %0d records at their deadline and %0d one cycle after",
                      host_line, cell_index, deadline_hits[cell_index], deadline_late_by_one[cell_index]));
    if (misses != deadline_flags[cell_index])
      error($sformatf("host.txt line %0d: CNT_DLMISS of cell %0d reads %0d, %0d records are flagged", host_line,
                      cell_index, misses, deadline_flags[cell_index]));
  endtask

  // Budget parking in dl_las, seen through the probes the interface specification names in u_las.
  // An RE of a job with no parked RE that enters an engine while another job's RE has been parked
  // for PARK_SETTLE cycles is the park_beside event. The hold_beside event is the same entry while
  // the other job still has REs parked from a park in which one of its REs was held at the input
  // with PARK_LIMIT REs of the job parked. The park_pair event is the first cycle in which two jobs
  // or more have REs parked, more than PARK_LIMIT together. park_progress fails when such an RE waits at
  // the dl_las input for more than its limit while a job is parked, not counting cycles in which
  // an RE is held at the input or dl_soft holds off a search result, because the specification
  // lets both stop the input. A kill drops parked REs without a resolve, so these actions suit
  // cases without kills.
  localparam int PARK_SETTLE = 32;
  localparam int JOB_SLOTS = 16;
`ifdef DL_REDUCED
  localparam int PARK_LIMIT = 8;
`else
  localparam int PARK_LIMIT = 32;
`endif
  int unsigned park_count[JOB_SLOTS];
  longint unsigned park_start[JOB_SLOTS];
  bit park_held[JOB_SLOTS];
  int unsigned park_most = 0;
  int unsigned holds_at_limit = 0;
  int unsigned holds_below_limit = 0;
  int unsigned hold_beside_takes = 0;
  longint unsigned hold_beside_at = 0;
  int unsigned pair_most = 0;
  longint unsigned pair_at = 0;
  int unsigned parks_seen = 0;
  int unsigned resolves_seen = 0;
  int unsigned beside_takes = 0;
  longint unsigned beside_at = 0;
  longint unsigned park_stall = 0;
  longint unsigned park_stall_worst = 0;
  longint unsigned park_stall_limit = 0;
  bit park_progress_on = 0;
  bit park_progress_failed = 0;

`ifdef DL_LAS_PARK_PROBES
`ifdef DL_REDUCED
`define TB_LAS u_dut.u_top.u_las
`else
`define TB_LAS u_dut.u_las
`endif
  wire las_park_valid = `TB_LAS.park_valid;
  wire [$clog2(JOB_SLOTS)-1:0] las_park_job = `TB_LAS.park_job;
  wire las_resolve_valid = `TB_LAS.resolve_valid;
  wire [$clog2(JOB_SLOTS)-1:0] las_resolve_job = `TB_LAS.resolve_job;
  wire [JOB_SLOTS-1:0] las_early_leave = `TB_LAS.early_leave;
  wire las_hold_valid = `TB_LAS.hold_valid;
  wire las_take_valid = `TB_LAS.engine_take_valid;
  wire [$clog2(JOB_SLOTS)-1:0] las_take_job = `TB_LAS.engine_take_job;
  wire las_in_valid = `TB_LAS.mre_valid;
  wire [$clog2(JOB_SLOTS)-1:0] las_in_job = `TB_LAS.mre_job;
  wire las_out_stalled = `TB_LAS.lre_valid && !`TB_LAS.lre_ready;
  always @(negedge clk) las_holding = rst_n && las_hold_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (park_count[j]) park_count[j] <= 0;
      foreach (park_held[j]) park_held[j] <= 0;
      park_stall <= 0;
    end else begin
      automatic bit parked = 0;
      automatic bit parked_long = 0;
      automatic bit parked_held = 0;
      automatic int unsigned parked_jobs = 0;
      automatic int unsigned parked_total = 0;
      automatic bit other_take = las_take_valid && park_count[las_take_job] == 0 &&
                                 !(las_park_valid && las_park_job == las_take_job);
      automatic bit other_waiting = las_in_valid && park_count[las_in_job] == 0;
      automatic bit excused = las_hold_valid || las_out_stalled;
      for (int j = 0; j < JOB_SLOTS; j++)
        if (park_count[j] != 0) begin
          parked = 1;
          if (cycle - park_start[j] >= PARK_SETTLE) parked_long = 1;
          if (park_held[j]) parked_held = 1;
          parked_jobs++;
          parked_total += park_count[j];
        end

      if (parked_jobs >= 2) begin
        if (parked_total > pair_most) pair_most = parked_total;
        if (parked_total > PARK_LIMIT && pair_at == 0) pair_at = cycle;
      end

      if (other_take && parked_long) begin
        beside_takes++;
        if (beside_at == 0) beside_at = cycle;
      end

      if (other_take && parked_held) begin
        hold_beside_takes++;
        if (hold_beside_at == 0) hold_beside_at = cycle;
      end

      // A hold below the limit is left to the dl_las checker, and counted here only
      if (las_hold_valid) begin
        if (park_count[las_park_job] >= PARK_LIMIT) begin
          holds_at_limit++;
          park_held[las_park_job] <= 1;
        end else holds_below_limit++;
      end

      if (!parked || !other_waiting || other_take || excused) park_stall <= 0;
      else begin
        park_stall <= park_stall + 1;
        if (park_stall + 1 > park_stall_worst) park_stall_worst <= park_stall + 1;
        if (park_progress_on && !park_progress_failed && park_stall + 1 > park_stall_limit) begin
          park_progress_failed <= 1;
          error($sformatf("an RE of job slot %0d waited %0d cycles at the dl_las input while a job was parked",
                          las_in_job, park_stall + 1));
        end
      end

      for (int j = 0; j < JOB_SLOTS; j++) begin
        automatic bit add = las_park_valid && las_park_job == j;
        automatic bit resolve = las_resolve_valid && las_resolve_job == j;
        automatic int remove = resolve + las_early_leave[j];
        if (add && park_count[j] == 0) park_start[j] <= cycle;
        park_count[j] <= park_count[j] + add - remove;
        if (park_count[j] + add - remove > park_most) park_most <= park_count[j] + add - remove;
        if (park_count[j] + add - remove == 0) park_held[j] <= 0;
        if (remove > park_count[j]) error($sformatf("job slot %0d counted off with no RE parked", j));
      end
      if (las_park_valid) parks_seen++;
      if (las_resolve_valid) resolves_seen++;
    end
  end
`endif

  function automatic void park_summary();
    if (!park_progress_on) return;
    $display("NOTE %s: %0d REs parked, %0d resolved, %0d REs of other jobs entered beside a parked RE, longest wait %0d cycles",
             case_name, parks_seen, resolves_seen, beside_takes, park_stall_worst);
    $display("NOTE %s: at most %0d REs of a job parked, %0d hold cycles at the limit of %0d and %0d below it, %0d REs of other jobs entered beside a job held at the limit",
             case_name, park_most, holds_at_limit, PARK_LIMIT, holds_below_limit, hold_beside_takes);
    $display("NOTE %s: at most %0d REs parked while two jobs or more had REs parked", case_name, pair_most);
  endfunction

  // Reach checks. At the first cycle an event of a job is seen at the ports, every condition
  // must hold; an event that never comes fails the case at its end.
  string reach_text[$];
  bit reach_met[$];
  bit reach_seen[$];

  function automatic bit event_seen(string kind, int cell_index, int unsigned index, int unsigned tile);
    longint unsigned addr = ring_entry(cell_index, index);
    case (kind)
      "rderr": return race_rderr_at.exists(addr);
      "wrerr": return race_wrerr_at.exists(addr);
      "iq": return race_tile_at.exists(addr << 8 | tile);
      "fetched": return job_state(cell_index, addr) >= 1;
      "written": return race_writes.exists(addr);
      "done": return job_state(cell_index, addr) == 4;
      "park_beside": return beside_at != 0;
      "hold_beside": return hold_beside_at != 0;
      "park_pair": return pair_at != 0;
      default: return 0;
    endcase
  endfunction

  task automatic reach_watch(int k, string kind, int cell_index, int unsigned index, int unsigned tile,
                             int cond_cell[$], int unsigned cond_idx[$], int unsigned cond_st[$]);
    string states;
    bit all_hold = 1;
    while (!event_seen(kind, cell_index, index, tile)) @(negedge clk);
    reach_seen[k] = 1;
    states = "";
    foreach (cond_cell[i]) begin
      longint unsigned addr = ring_entry(cond_cell[i], cond_idx[i]);
      bit holds = cond_is(cond_cell[i], cond_idx[i], cond_st[i]);
      all_hold &= holds;
      states = {states, $sformatf("%0scell %0d descriptor %0d state %0d, %0d write bursts%0s (%0s %0s)",
                                  i ? ", " : "", cond_cell[i], cond_idx[i], job_state(cond_cell[i], addr),
                                  race_writes.exists(addr) ? race_writes[addr] : 0,
                                  fetch_open(addr) ? ", fetch open" : "", STATE_NAMES[cond_st[i]],
                                  holds ? "holds" : "fails")};
    end
    if (all_hold) begin
      reach_met[k] = 1;
      $display("NOTE %s: reach %s met at cycle %0d: %s", case_name, reach_text[k], cycle, states);
    end else error($sformatf("reach %s missed at cycle %0d: %s", reach_text[k], cycle, states));
  endtask

  // reach NAME KIND:CELL:INDEX[:TILE] CELL:INDEX:STATE ...
  task automatic reach_arm(string tokens[$], output bit understood);
    string parts[$];
    string part = "";
    longint unsigned value[3];
    int cond_cell[$];
    int unsigned cond_idx[$];
    int unsigned cond_st[$];
    int k;
    understood = 0;
    for (int i = 0; i <= tokens[2].len(); i++)
      if (i == tokens[2].len() || tokens[2][i] == ":") begin
        parts.push_back(part);
        part = "";
      end else part = {part, string'(tokens[2][i])};
    value = '{0, 0, 0};
    if (parts.size() == 1 && (parts[0] == "park_beside" || parts[0] == "hold_beside" || parts[0] == "park_pair"))
    begin
`ifndef DL_LAS_PARK_PROBES
      error($sformatf("host.txt line %0d: this build has no dl_las park probes", host_line));
`endif
    end else begin
      if (parts.size() < 3 || parts.size() > 4) return;
      if (!(parts[0] == "rderr" || parts[0] == "wrerr" || parts[0] == "iq" || parts[0] == "fetched" ||
            parts[0] == "written" || parts[0] == "done"))
        return;
      if ((parts[0] == "iq") != (parts.size() == 4)) return;
    end
    for (int i = 1; i < parts.size(); i++) if (!parse_number(parts[i], 0, value[i-1])) return;
    if (value[0] >= 8) return;
    for (int i = 3; i < tokens.size(); i++) begin
      int cell_index;
      int unsigned index, state;
      if (!parse_cond(tokens[i], 1, cell_index, index, state)) return;
      cond_cell.push_back(cell_index);
      cond_idx.push_back(index);
      cond_st.push_back(state);
    end
    understood = 1;
    k = reach_text.size();
    reach_text.push_back(tokens[1]);
    reach_met.push_back(0);
    reach_seen.push_back(0);
    fork
      reach_watch(k, parts[0], int'(value[0]), int'(value[1]), int'(value[2]), cond_cell, cond_idx, cond_st);
    join_none
  endtask

  function automatic void reach_summary();
    foreach (reach_text[k])
      if (!reach_seen[k]) error($sformatf("reach %s: its event was never seen", reach_text[k]));
  endfunction

  // A held range must catch count transactions within limit cycles
  task automatic await_held(longint unsigned base, longint unsigned limit, int unsigned count);
    longint unsigned start = cycle;
    while (u_mem.held_count(base) < count) begin
      if (cycle - start > limit) begin
        error($sformatf("host.txt line %0d: %0d of %0d transactions held at %010h after %0d cycles", host_line,
                        u_mem.held_count(base), count, base, limit));
        return;
      end
      @(negedge clk);
    end
    $display("NOTE %s: %0d transactions held at %010h after %0d cycles", case_name, u_mem.held_count(base), base,
             cycle - start);
  endtask

  // The released reads of a held range must have sent their last beats within limit cycles
  task automatic await_delivered(longint unsigned base, longint unsigned limit);
    longint unsigned start = cycle;
    while (u_mem.released_open(base) != 0 || !u_mem.hold_delivered.exists(base)) begin
      if (cycle - start > limit) begin
        error($sformatf("host.txt line %0d: released reads at %010h not delivered after %0d cycles", host_line, base,
                        limit));
        return;
      end
      @(negedge clk);
    end
    $display("NOTE %s: released reads at %010h delivered at cycle %0d", case_name, base, u_mem.hold_delivered[base]);
  endtask

  // A job must reach its state within limit cycles
  task automatic await_state(int cell_index, int unsigned index, int unsigned state, longint unsigned limit);
    longint unsigned start = cycle;
    while (!cond_is(cell_index, index, state)) begin
      if (cycle - start > limit) begin
        error($sformatf("host.txt line %0d: cell %0d descriptor %0d not in state %s after %0d cycles", host_line,
                        cell_index, index, STATE_NAMES[state], limit));
        return;
      end
      @(negedge clk);
    end
    $display("NOTE %s: cell %0d descriptor %0d in state %s after %0d cycles", case_name, cell_index, index,
             STATE_NAMES[state], cycle - start);
  endtask

  // Two held write responses delivered gap cycles apart
  task automatic release_spaced(int gap, longint unsigned first, longint unsigned second);
    longint unsigned start = cycle;
    longint signed spacing;
    @(negedge clk);
    u_mem.release_hold(first);
    repeat (gap) @(negedge clk);
    u_mem.release_hold(second);
    while (!(u_mem.hold_delivered.exists(first) && u_mem.hold_delivered.exists(second))) begin
      if (cycle - start > 10_000) begin
        error($sformatf("host.txt line %0d: released responses at %010h and %010h not delivered", host_line, first,
                        second));
        return;
      end
      @(negedge clk);
    end
    spacing = longint'(u_mem.hold_delivered[second]) - longint'(u_mem.hold_delivered[first]);
    $display("NOTE %s: write responses at %010h and %010h delivered %0d cycles apart", case_name, first, second,
             spacing);
    if (spacing < gap - 1 || spacing > gap + 1)
      error($sformatf("host.txt line %0d: write responses delivered %0d cycles apart, not %0d", host_line, spacing,
                      gap));
  endtask

  // The REs done of a record count only tiles whose every LLR byte was stored by a burst that
  // answered OKAY
  task automatic tiles_written(int cell_index, int unsigned index);
    logic [255:0] record = record_at(cell_index, index);
    longint unsigned done = record[64+:32];
    int j = -1;
    logic [511:0] beat;
    longint unsigned prb_count, symbols, full;
    foreach (jobs[i]) if (jobs[i].cell_index == cell_index && jobs[i].tag == record[32+:32]) j = i;
    if (j < 0 || !race_desc.exists(jobs[j].ring_addr)) begin
      error($sformatf("host.txt line %0d: record %0d of cell %0d matches no fetched descriptor", host_line, index,
                      cell_index));
      return;
    end
    beat = race_desc[jobs[j].ring_addr];
    prb_count = beat[32+16+:9];
    symbols = beat[64+:4];
    full = whole_tiles(beat);
    $display("NOTE %s: record %0d of cell %0d reports %0d REs done, %0d of %0d tiles fully written", case_name,
             index, cell_index, done, full, prb_count);
    if (done % (symbols * 12) != 0 || done / (symbols * 12) > full)
      error($sformatf("host.txt line %0d: record %0d of cell %0d reports %0d REs done with %0d tiles fully written",
                      host_line, index, cell_index, done, full));
  endtask

  // Tiles of a job with every LLR byte stored by a burst that answered OKAY
  function automatic longint unsigned whole_tiles(logic [511:0] beat);
    longint unsigned prb_count = beat[32+16+:9];
    longint unsigned symbols = beat[64+:4];
    longint unsigned layers = beat[64+16+:5];
    longint unsigned stride = beat[7*32+:32];
    longint unsigned llr = longint'(beat[13*32+24+:8]) << 32 | beat[11*32+:32];
    longint unsigned full = 0;
    for (longint unsigned p = 0; p < prb_count; p++) begin
      bit whole = 1;
      for (longint unsigned l = 0; l < layers && whole; l++) begin
        longint unsigned q = 2 + 2 * beat[3*32+2*l+:2];
        for (longint unsigned s = 0; s < symbols && whole; s++) begin
          longint unsigned first = llr + l * stride + (s * prb_count * 12 + p * 12) * q;
          longint unsigned last = first + 12 * q - 1;
          for (longint unsigned a = first & ~64'h3F; a <= last && whole; a += 64) begin
            logic [63:0] need = '1;
            if (a < first) need = need << (first - a);
            if (a + 63 > last) need = need >> (a + 63 - last);
            if ((u_mem.good_mask(a) & need) != need) whole = 0;
          end
        end
      end
      if (whole) full++;
    end
    return full;
  endfunction

  // Every record with a non-zero status reports as REs done exactly symbols*12 for each such
  // tile. A descriptor that failed validation wrote nothing and reports none.
  function automatic void check_done(int job, logic [255:0] record);
    logic [7:0] status = record[7:0];
    logic [7:0] code = record[15:8];
    longint unsigned done = record[64+:32];
    longint unsigned symbols;
    longint unsigned full = 0;
    logic [511:0] beat;
    if (!race_desc.exists(jobs[job].ring_addr)) begin
      error($sformatf("cell %0d tag %08h: record of status %0d with no fetched descriptor", jobs[job].cell_index,
                      jobs[job].tag, status));
      return;
    end
    beat = race_desc[jobs[job].ring_addr];
    symbols = beat[64+:4];
    if (!(status == 1 || (status == 4 && code != 8'h18))) full = whole_tiles(beat);
    if (done != 12 * symbols * full)
      error($sformatf("cell %0d tag %08h: record of status %0d code %02h reports %0d REs done, %0d tiles written make %0d",
                      jobs[job].cell_index, jobs[job].tag, status, code, done, full, 12 * symbols * full));
    else
      $display("NOTE %s: cell %0d tag %08h, status %0d, %0d REs done from %0d tiles written", case_name,
               jobs[job].cell_index, jobs[job].tag, status, done, full);
  endfunction

  // Aborts aimed from a port event of a job: iq:CELL:INDEX:TILE (first IQ read of the tile),
  // written:CELL:INDEX (first write burst), rderr:CELL:INDEX and wrerr:CELL:INDEX
  longint race_gap = 0;

  function automatic bit parse_event(string token, output string kind, output int cell_index,
                                     output int unsigned index, output int unsigned tile);
    string parts[$];
    string part = "";
    longint unsigned value[3];
    for (int i = 0; i <= token.len(); i++)
      if (i == token.len() || token[i] == ":") begin
        parts.push_back(part);
        part = "";
      end else part = {part, string'(token[i])};
    if (parts.size() < 3) return 0;
    kind = parts[0];
    if (!(kind == "iq" || kind == "written" || kind == "rderr" || kind == "wrerr")) return 0;
    if ((kind == "iq") != (parts.size() == 4) || parts.size() > 4) return 0;
    value = '{0, 0, 0};
    for (int i = 1; i < parts.size(); i++) if (!parse_number(parts[i], 0, value[i-1])) return 0;
    if (value[0] >= 8) return 0;
    cell_index = int'(value[0]);
    index = int'(value[1]);
    tile = int'(value[2]);
    return 1;
  endfunction

  function automatic bit event_at(string kind, int cell_index, int unsigned index, int unsigned tile,
                                  output longint unsigned at);
    longint unsigned addr = ring_entry(cell_index, index);
    case (kind)
      "iq": if (race_tile_at.exists(addr << 8 | tile)) at = race_tile_at[addr << 8 | tile]; else return 0;
      "written": if (race_written_at.exists(addr)) at = race_written_at[addr]; else return 0;
      "rderr": if (race_rderr_at.exists(addr)) at = race_rderr_at[addr]; else return 0;
      "wrerr": if (race_wrerr_at.exists(addr)) at = race_wrerr_at[addr]; else return 0;
      default: return 0;
    endcase
    return 1;
  endfunction

  task automatic await_event(string token, longint unsigned limit, output bit seen, output longint unsigned at);
    string kind;
    int cell_index;
    int unsigned index, tile;
    longint unsigned start = cycle;
    seen = 0;
    void'(parse_event(token, kind, cell_index, index, tile));
    while (!event_at(kind, cell_index, index, tile, at)) begin
      if (cycle - start > limit) begin
        error($sformatf("host.txt line %0d: event %s not seen in %0d cycles", host_line, token, limit));
        return;
      end
      @(negedge clk);
    end
    seen = 1;
  endtask

  // The cycles from one event to another are kept as the gap that abort_after adds to its offset
  task automatic event_gap(string from, string to, longint unsigned limit);
    bit seen;
    longint unsigned first, second;
    await_event(from, limit, seen, first);
    if (!seen) return;
    await_event(to, limit, seen, second);
    if (!seen) return;
    race_gap = longint'(second) - longint'(first);
    $display("NOTE %s: %s at cycle %0d, %s %0d cycles later", case_name, from, first, to, race_gap);
  endtask

  // The abort write is started the gap plus OFFSET cycles after the event. The host takes the same
  // number of cycles for every such write, so a sweep of OFFSET moves the abort one cycle at a time.
  task automatic abort_after(int cell_index, string token, longint offset, longint unsigned limit);
    bit seen;
    longint unsigned at, applied;
    longint target;
    longint unsigned addr;
    string kind;
    int event_cell;
    int unsigned index, tile;
    await_event(token, limit, seen, at);
    if (!seen) return;
    void'(parse_event(token, kind, event_cell, index, tile));
    addr = ring_entry(event_cell, index);
    target = longint'(at) + race_gap + offset;
    @(negedge clk);
    if (longint'(cycle) > target) begin
      error($sformatf("host.txt line %0d: abort cannot start at cycle %0d, %0d cycles after %s, from cycle %0d",
                      host_line, target, race_gap + offset, token, cycle));
      return;
    end
    while (longint'(cycle) < target) @(negedge clk);
    timed_write(cell_reg(cell_index, 'h00), 32'h4, applied);
    $display("NOTE %s: abort of cell %0d applied at cycle %0d, %0d cycles after %s, %0s", case_name, cell_index,
             applied, applied - at, token,
             race_written_at.exists(addr) ?
                 $sformatf("first write burst of the job %0d cycles before", longint'(applied) - longint'(race_written_at[addr])) :
                 "no write burst of the job yet");
  endtask

  // No byte of the range written since reset
  task automatic unwritten(longint unsigned base, longint unsigned limit);
    int unsigned count = 0;
    for (longint unsigned a = base & ~64'h3F; a <= limit; a += 64)
      if (u_mem.written_since_reset.exists(a >> 6))
        for (int b = 0; b < 64; b++)
          if (a + b >= base && a + b <= limit && u_mem.written_since_reset[a>>6][b]) count++;
    if (count != 0)
      error($sformatf("host.txt line %0d: %0d bytes of %010h..%010h written", host_line, count, base, limit));
  endtask

  function automatic bit parse_signed(string token, output longint value);
    longint unsigned magnitude;
    bit negative = token.len() > 1 && token[0] == "-";
    if (!parse_number(negative ? token.substr(1, token.len() - 1) : token, 0, magnitude)) return 0;
    value = negative ? -longint'(magnitude) : longint'(magnitude);
    return 1;
  endfunction

  // Register port taken apart: every handshake seen while rst_n is low fails, and irq is kept by
  // seen edge for the last 64 cycles
  logic [7:0] irq_by_edge[64];

  always @(posedge clk) begin
    irq_by_edge[cycle%64] <= irq;
    if (!rst_n && ((s_axil_awvalid && s_axil_awready) || (s_axil_wvalid && s_axil_wready) ||
                   (s_axil_arvalid && s_axil_arready) || (s_axil_bvalid && s_axil_bready) ||
                   (s_axil_rvalid && s_axil_rready)))
      error("AXI4-Lite handshake while rst_n is low");
  end

  task automatic await_bvalid();
    do @(posedge clk); while (!s_axil_bvalid);
  endtask

  task automatic await_rvalid();
    do @(posedge clk); while (!s_axil_rvalid);
  endtask

  // One write whose AW leads its W by lead cycles, or trails it when lead is negative. From 8
  // cycles apart, a read of the register is made before the second half is presented, and it
  // must return the old value. BVALID must wait for both handshakes.
  task automatic write_apart(logic [11:0] addr, logic [31:0] data, logic [31:0] old, int lead);
    longint unsigned aw_at, w_at, b_at, ar_at, r_at;
    longint unsigned start = cycle;
    logic [1:0] resp, rresp;
    logic [31:0] seen = old;
    int unsigned apart = (lead < 0) ? -lead : lead;
    bit aw_first = lead >= 0;
    fork
      if (aw_first) u_host.send_aw(addr, cycle, aw_at);
      else u_host.send_w(data, 4'hF, cycle, w_at);
      begin
        if (apart >= 8) begin
          u_host.send_ar(addr, cycle, ar_at);
          u_host.take_r(0, cycle, seen, rresp, r_at);
        end
        while (cycle < start + apart) @(posedge clk);
        if (aw_first) u_host.send_w(data, 4'hF, cycle, w_at);
        else u_host.send_aw(addr, cycle, aw_at);
      end
      u_host.take_b(0, cycle, resp, b_at);
    join
    @(posedge clk);
    if (resp !== 2'b00) error($sformatf("host.txt line %0d: write of %03h answered %0d", host_line, addr, resp));
    if (seen !== old)
      error($sformatf("host.txt line %0d: read of %03h between the halves of its write gave %08h, not %08h", host_line,
                      addr, seen, old));
    if (bvalid_rise <= aw_at || bvalid_rise <= w_at)
      error($sformatf("host.txt line %0d: BVALID seen at %0d, AW taken at %0d and W at %0d", host_line, bvalid_rise,
                      aw_at, w_at));
    $display("NOTE %s: write of %03h with AW taken at %0d, W at %0d, BVALID seen at %0d", case_name, addr, aw_at,
             w_at, bvalid_rise);
  endtask

  // A write whose response is held for hold cycles. A read during the hold must return the new
  // value, and a second write presented during the hold must not be taken before the response.
  // Should it be taken early all the same, a read made once it is in must still return the first
  // value unless its data was sampled after the second write's BVALID edge.
  task automatic write_held(logic [11:0] addr, logic [31:0] first, logic [31:0] second, int unsigned hold);
    longint unsigned aw_at, w_at, b_at, aw2_at, w2_at, b2_at, ar_at, r_at, ar3_at, r3_at, r3_rise, b2_rise;
    logic [1:0] resp, resp2, rresp, rresp3;
    logic [31:0] seen, seen3;
    fork
      u_host.send_aw(addr, cycle, aw_at);
      u_host.send_w(first, 4'hF, cycle, w_at);
      begin
        u_host.take_b(hold, cycle, resp, b_at);
        u_host.take_b(0, cycle, resp2, b2_at);
        b2_rise = bvalid_rise;
      end
      begin
        await_bvalid();
        u_host.send_ar(addr, cycle, ar_at);
        u_host.take_r(0, cycle, seen, rresp, r_at);
        fork
          u_host.send_aw(addr, cycle, aw2_at);
          u_host.send_w(second, 4'hF, cycle, w2_at);
        join
        u_host.send_ar(addr, cycle, ar3_at);
        u_host.take_r(0, cycle, seen3, rresp3, r3_at);
        r3_rise = rvalid_rise;
      end
    join
    if (resp !== 2'b00 || resp2 !== 2'b00 || rresp !== 2'b00 || rresp3 !== 2'b00)
      error($sformatf("host.txt line %0d: held write of %03h answered %0d, %0d, %0d and %0d", host_line, addr, resp,
                      resp2, rresp, rresp3));
    if (seen !== first)
      error($sformatf("host.txt line %0d: read of %03h while its write response was held gave %08h, not %08h",
                      host_line, addr, seen, first));
    if (seen3 !== (r3_rise <= b2_rise ? first : second))
      error($sformatf("host.txt line %0d: read of %03h with RVALID seen at %0d gave %08h, second BVALID seen at %0d",
                      host_line, addr, r3_rise, seen3, b2_rise));
    if (aw2_at < b_at || w2_at < b_at)
      error($sformatf("host.txt line %0d: next write taken at %0d and %0d, its predecessor's response at %0d",
                      host_line, aw2_at, w2_at, b_at));
    $display("NOTE %s: response of %03h held to %0d, read taken at %0d, next AW at %0d and W at %0d", case_name, addr,
             b_at, r_at, aw2_at, w2_at);
  endtask

  // A read whose data is held for hold cycles while a write changes the register. The held data
  // must be the value at its RVALID edge, and a second read must not be taken before it.
  task automatic read_held(logic [11:0] addr, logic [31:0] old, logic [31:0] new_value, int unsigned hold);
    longint unsigned ar_at, r_at, ar2_at, r2_at;
    logic [1:0] rresp, rresp2;
    logic [31:0] seen, seen2;
    fork
      u_host.send_ar(addr, cycle, ar_at);
      u_host.take_r(hold, cycle, seen, rresp, r_at);
      begin
        await_rvalid();
        host_write(addr, new_value);
        u_host.send_ar(addr, cycle, ar2_at);
      end
    join
    u_host.take_r(0, cycle, seen2, rresp2, r2_at);
    if (rresp !== 2'b00 || rresp2 !== 2'b00)
      error($sformatf("host.txt line %0d: held read of %03h answered %0d and %0d", host_line, addr, rresp, rresp2));
    if (seen !== old || seen2 !== new_value)
      error($sformatf("host.txt line %0d: held read of %03h gave %08h and the next %08h, not %08h and %08h", host_line,
                      addr, seen, seen2, old, new_value));
    if (ar2_at < r_at)
      error($sformatf("host.txt line %0d: next read taken at %0d, its predecessor's data at %0d", host_line, ar2_at,
                      r_at));
    $display("NOTE %s: data of %03h held to %0d, next read taken at %0d", case_name, addr, r_at, ar2_at);
  endtask

  // A write and a read presented from the first reset edge and held through the reset. Neither
  // may be taken before rst_n is high, and both must complete after it.
  task automatic reset_requests(bit block_only, int unsigned cycles, logic [11:0] write_addr, logic [31:0] data,
                                logic [11:0] read_addr, logic [31:0] reset_value);
    longint unsigned aw_at, w_at, b_at, ar_at, r_at;
    longint unsigned released = 0;
    logic [1:0] resp, rresp;
    logic [31:0] seen;
    if (block_only) begin
      if (!u_mem.idle()) error($sformatf("host.txt line %0d: block reset with memory transactions open", host_line));
      mem_hold = 1'b1;
    end
    tb_pkg::host_requests_in_reset = 1;
    rst_n <= 1'b0;
    @(posedge clk);
    fork
      u_host.send_aw(write_addr, cycle, aw_at);
      u_host.send_w(data, 4'hF, cycle, w_at);
      u_host.take_b(0, cycle, resp, b_at);
      u_host.send_ar(read_addr, cycle, ar_at);
      u_host.take_r(0, cycle, seen, rresp, r_at);
      begin
        repeat (cycles - 1) @(posedge clk);
        rst_n <= 1'b1;
        released = cycle + 1;
        forget_rings();
        @(posedge clk);
        mem_hold = 1'b0;
      end
    join
    tb_pkg::host_requests_in_reset = 0;
    if (resp !== 2'b00 || rresp !== 2'b00)
      error($sformatf("host.txt line %0d: requests held through reset answered %0d and %0d", host_line, resp, rresp));
    if (seen !== reset_value)
      error($sformatf("host.txt line %0d: read of %03h held through reset gave %08h, not %08h", host_line, read_addr,
                      seen, reset_value));
    $display("NOTE %s: rst_n high from edge %0d, AW taken at %0d, W at %0d, AR at %0d", case_name, released, aw_at,
             w_at, ar_at);
  endtask

  // A write response and read data left waiting when a reset starts are dropped: neither comes
  // back within 32 cycles of the reset's end, and the next write and read complete as usual.
  task automatic reset_held(bit block_only, int unsigned cycles, logic [11:0] addr, logic [31:0] data,
                            logic [31:0] later);
    longint unsigned aw_at, w_at, ar_at;
    logic [31:0] seen;
    fork
      u_host.send_aw(addr, cycle, aw_at);
      u_host.send_w(data, 4'hF, cycle, w_at);
      u_host.send_ar(addr, cycle, ar_at);
    join
    while (!(s_axil_bvalid && s_axil_rvalid)) @(posedge clk);
    if (block_only) mem_hold = 1'b1;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    forget_rings();
    repeat (32) begin
      @(posedge clk);
      mem_hold = 1'b0;
      if (s_axil_bvalid || s_axil_rvalid)
        error($sformatf("host.txt line %0d: %s left from before the reset", host_line,
                        s_axil_bvalid ? "write response" : "read data"));
    end
    host_write(addr, later);
    host_read(addr, seen);
    if (seen !== later)
      error($sformatf("host.txt line %0d: %03h reads %08h after the reset and a write of %08h", host_line, addr, seen,
                      later));
  endtask

  // Half of a write (its address or its data) presented alone, taken or still waiting, when a
  // reset of N cycles starts. The host drops it in the reset, so no write may follow from it.
  task automatic reset_half(bit block_only, int unsigned cycles, bit address_half, logic [11:0] addr,
                            logic [31:0] data);
    bit taken;
    tb_pkg::host_requests_in_reset = 1;
    u_host.offer_half(address_half, addr, data, 12, taken);
    if (block_only) mem_hold = 1'b1;
    rst_n <= 1'b0;
    @(posedge clk);
    u_host.drop_requests();
    repeat (cycles - 1) @(posedge clk);
    rst_n <= 1'b1;
    forget_rings();
    @(posedge clk);
    mem_hold = 1'b0;
    tb_pkg::host_requests_in_reset = 0;
    repeat (32) begin
      @(posedge clk);
      if (s_axil_bvalid) error($sformatf("host.txt line %0d: write response after a reset that cut half a write",
                                         host_line));
    end
    if (address_half) $display("NOTE %s: write address of %03h %0s before the reset", case_name, addr,
                               taken ? "taken" : "not taken");
    else $display("NOTE %s: write data of %03h %0s before the reset", case_name, addr, taken ? "taken" : "not taken");
  endtask

  // irq[cell] must hold its old level at the edge a register write takes effect and its new level
  // from the next edge
  task automatic irq_follow(int cell_index, logic [11:0] addr, logic [31:0] data, bit old_level, bit new_level);
    longint unsigned seen;
    timed_write(addr, data, seen);
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (irq_by_edge[seen%64][cell_index] !== old_level || irq_by_edge[(seen+1)%64][cell_index] !== new_level ||
        irq_by_edge[(seen+2)%64][cell_index] !== new_level)
      error($sformatf("host.txt line %0d: irq %0d around the write of %03h went %0d, %0d, %0d, not %0d, %0d, %0d",
                      host_line, cell_index, addr, irq_by_edge[seen%64][cell_index],
                      irq_by_edge[(seen+1)%64][cell_index], irq_by_edge[(seen+2)%64][cell_index], old_level, new_level,
                      new_level));
  endtask

  // Edges at which every DRING_PROD write took effect and every completion AW was taken, per cell
  // since reset
  longint unsigned prod_write_edge[8][$];
  longint unsigned record_aw_edge[8][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (prod_write_edge[c]) prod_write_edge[c].delete();
      foreach (record_aw_edge[c]) record_aw_edge[c].delete();
    end else begin
      if (s_axil_bvalid && !race_bvalid_q && race_aw_addr >= 12'h100 && race_aw_addr < 12'h500 &&
          race_aw_addr[6:0] == 7'h2C && race_w_strb == 4'hF)
        prod_write_edge[(race_aw_addr-12'h100)>>7].push_back(cycle - 1);
      if (m_axi_awvalid && m_axi_awready)
        for (int c = 0; c < 8; c++) begin
          automatic longint unsigned base = {cring_base[c][39:6], 6'd0};
          if (ring_set[c] && m_axi_awaddr >= base && m_axi_awaddr < base + pad64(cring_base[c][5:0] + 32 * cring_size[c]))
            record_aw_edge[c].push_back(cycle);
        end
    end
  end

  // Host write latency in fixed timing, from a call at a falling edge to the edge BVALID is first
  // seen. The ID register is read-only, so the measuring write changes nothing.
  task automatic write_latency(output longint unsigned latency);
    longint unsigned call;
    longint unsigned seen;
    @(negedge clk);
    call = cycle;
    timed_write(12'h000, 32'h0, seen);
    latency = seen - call;
  endtask

  // Releases the read held at base so that its first beat is taken at some edge, and applies the
  // register write offset edges after that beat. The memory presents the released read at the
  // edge after the release, so the write is started ahead of the release when the host is slower.
  task automatic write_at_beat(longint unsigned base, int unsigned offset, logic [11:0] addr, logic [31:0] data);
    longint unsigned start = cycle;
    longint unsigned latency;
    longint unsigned write_call;
    longint unsigned release_call;
    longint unsigned seen;
    longint unsigned applied;
    while (u_mem.held_count(base) == 0) begin
      if (cycle - start > 200_000) begin
        error($sformatf("host.txt line %0d: no read held at %010h after 200000 cycles", host_line, base));
        return;
      end
      @(negedge clk);
    end
    write_latency(latency);

    @(negedge clk);
    if (latency > 2 + offset) begin
      write_call = cycle;
      release_call = cycle + latency - 2 - offset;
    end else begin
      release_call = cycle;
      write_call = cycle + 2 + offset - latency;
    end
    fork
      begin
        while (cycle < write_call) @(negedge clk);
        timed_write(addr, data, seen);
      end
      begin
        while (cycle < release_call) @(negedge clk);
        u_mem.release_first(base);
      end
    join
    start = cycle;
    while (u_mem.first_taken == 0 && cycle - start < 1000) @(negedge clk);

    applied = seen - 1;
    beat_write_applied = applied;
    if (u_mem.first_taken == 0)
      error($sformatf("host.txt line %0d: released read at %010h not taken by cycle %0d", host_line, base, cycle));
    else if (applied != u_mem.first_taken + offset)
      error($sformatf("host.txt line %0d: write of %03h applied at edge %0d, beat at %010h taken at %0d, aimed %0d edges after it",
                      host_line, addr, applied, base, u_mem.first_taken, offset));
    else
      $display("NOTE %s: beat at %010h taken at edge %0d, write of %03h = %08h applied at edge %0d", case_name, base,
               u_mem.first_taken, addr, data, applied);
  endtask

  // A write and a read whose data is sampled exactly delay edges after the edge the write takes
  // effect at. Both latencies are measured first, the write on the ID register and the read on
  // the register to be read.
  task automatic read_after_write(logic [11:0] write_addr, logic [31:0] data, logic [11:0] read_addr,
                                  logic [31:0] expected, int unsigned delay);
    bit fixed = u_host.fixed_timing;
    longint unsigned write_lat;
    longint unsigned read_lat;
    longint unsigned call;
    longint unsigned write_call;
    longint unsigned read_call;
    logic [31:0] seen;
    write_latency(write_lat);
    @(negedge clk);
    call = cycle;
    timed_read(read_addr, seen);
    @(negedge clk);
    read_lat = rvalid_rise - call;

    @(negedge clk);
    if (write_lat + delay >= read_lat) begin
      write_call = cycle;
      read_call = cycle + write_lat + delay - read_lat;
    end else begin
      read_call = cycle;
      write_call = cycle + read_lat - write_lat - delay;
    end
    u_host.fixed_timing = 1;
    fork
      begin
        while (cycle < write_call) @(negedge clk);
        host_write(write_addr, data);
      end
      begin
        while (cycle < read_call) @(negedge clk);
        host_read(read_addr, seen);
      end
    join
    u_host.fixed_timing = fixed;
    @(negedge clk);

    if (rvalid_rise != bvalid_rise + delay)
      error($sformatf("host.txt line %0d: read of %03h sampled %0d edges after the write of %03h, aimed at %0d",
                      host_line, read_addr, longint'(rvalid_rise) - longint'(bvalid_rise), write_addr, delay));
    else if (seen !== expected)
      error($sformatf("host.txt line %0d: read of %03h sampled %0d edges after the write of %03h = %08h gave %08h, not %08h",
                      host_line, read_addr, delay, write_addr, data, seen, expected));
    else
      $display("NOTE %s: write of %03h applied at edge %0d, read of %03h at edge %0d gave %08h", case_name, write_addr,
               bvalid_rise - 1, read_addr, rvalid_rise - 1, seen);
  endtask

  // The age of a record can be no more than the edges from the doorbell that posted it to its AW.
  // Records and doorbells are counted since reset, so a case that checks this keeps its ring sizes.
  task automatic c3_bound(int cell_index, int unsigned index, int unsigned doorbell);
    logic [255:0] record = record_at(cell_index, index);
    longint unsigned age = record[96+:32];
    longint unsigned rung;
    longint unsigned issued;
    if (index >= record_aw_edge[cell_index].size() || doorbell == 0 ||
        doorbell > prod_write_edge[cell_index].size()) begin
      error($sformatf("host.txt line %0d: cell %0d has %0d completion writes and %0d DRING_PROD writes, no record %0d of doorbell %0d",
                      host_line, cell_index, record_aw_edge[cell_index].size(), prod_write_edge[cell_index].size(),
                      index, doorbell));
      return;
    end
    rung = prod_write_edge[cell_index][doorbell-1];
    issued = record_aw_edge[cell_index][index];
    $display("NOTE %s: record %0d of cell %0d, age %0d, doorbell %0d at edge %0d, AW at edge %0d", case_name, index,
             cell_index, age, doorbell, rung, issued);
    if (issued < rung || age > issued - rung)
      error($sformatf("host.txt line %0d: record %0d of cell %0d reports age %0d, its AW came %0d edges after doorbell %0d",
                      host_line, index, cell_index, age, longint'(issued) - longint'(rung), doorbell));
  endtask

  task automatic record_age(int cell_index, int unsigned index, longint unsigned low, longint unsigned high);
    logic [255:0] record = record_at(cell_index, index);
    longint unsigned age = record[96+:32];
    $display("NOTE %s: record %0d of cell %0d, age %0d, miss flag %0d", case_name, index, cell_index, age, record[24]);
    if (age < low || age > high)
      error($sformatf("host.txt line %0d: record %0d of cell %0d reports age %0d, not %0d to %0d", host_line, index,
                      cell_index, age, low, high));
  endtask

  // Waits for the read of a descriptor presented after the beat of the last write_at_beat
  task automatic await_desc_read(int cell_index, int unsigned index, output bit seen, output longint unsigned at);
    longint unsigned addr = ring_entry(cell_index, index);
    longint unsigned start = cycle;
    while (!(desc_ar_at.exists(addr) && desc_ar_at[addr] > u_mem.first_taken) && cycle - start < 20_000)
      @(negedge clk);
    seen = desc_ar_at.exists(addr) && desc_ar_at[addr] > u_mem.first_taken;
    at = seen ? desc_ar_at[addr] : 0;
    if (!seen)
      error($sformatf("host.txt line %0d: descriptor %0d of cell %0d at %010h not read within 20000 cycles",
                      host_line, index, cell_index, addr));
  endtask

  // The read must have been presented no later than the last write_at_beat write, so that a
  // sweep of that write has reached past the fetch
  task automatic fetched_by_write(int cell_index, int unsigned index);
    bit seen;
    longint unsigned at;
    await_desc_read(cell_index, index, seen, at);
    if (!seen) return;
    if (at > beat_write_applied)
      error($sformatf("host.txt line %0d: descriptor %0d of cell %0d read at edge %0d, after the write at edge %0d",
                      host_line, index, cell_index, at, beat_write_applied));
    else
      $display("NOTE %s: descriptor %0d of cell %0d read at edge %0d, write applied at edge %0d", case_name, index,
               cell_index, at, beat_write_applied);
  endtask

  // Edges from the beat of the last write_at_beat to the read of a descriptor, which must be the
  // same for every fetch_gap of the case
  longint unsigned fetch_gap_first = 0;
  bit fetch_gap_seen = 0;

  task automatic fetch_gap(int cell_index, int unsigned index);
    bit seen;
    longint unsigned at;
    await_desc_read(cell_index, index, seen, at);
    if (!seen) return;
    $display("NOTE %s: descriptor %0d of cell %0d read %0d edges after the beat, the write %0d edges after it",
             case_name, index, cell_index, at - u_mem.first_taken, beat_write_applied - u_mem.first_taken);
    if (!fetch_gap_seen) begin
      fetch_gap_seen = 1;
      fetch_gap_first = at - u_mem.first_taken;
    end else if (at - u_mem.first_taken != fetch_gap_first)
      error($sformatf("host.txt line %0d: descriptor %0d of cell %0d read %0d edges after the beat, against %0d in the first fetch_gap",
                      host_line, index, cell_index, at - u_mem.first_taken, fetch_gap_first));
  endtask

  task automatic race_action(string tokens[$], output bit understood);
    longint unsigned a, b, c, d, e, f;
    longint delta;
    string kind;
    int cell_index;
    int unsigned index, tile;
    understood = 1;
    if (tokens[0] == "write_strobe" && tokens.size() == 4 && parse_number(tokens[1], 1, a) &&
        parse_number(tokens[2], 1, b) && parse_number(tokens[3], 1, c) && c < 16) begin
      u_host.strobe = 4'(c);
      host_write(12'(a), 32'(b));
      u_host.strobe = 4'hF;
    end else if (tokens[0] == "write_ignored" && tokens.size() == 3 && parse_number(tokens[1], 1, a) &&
                 parse_number(tokens[2], 1, b)) begin
      logic [1:0] resp;
      u_host.write(12'(a), 32'(b), resp);
      if (resp !== 2'b00) error($sformatf("register write %03h = %08h answered %0d", a, b, resp));
    end else if (tokens[0] == "c3_deadline" && tokens.size() == 5 && parse_number(tokens[1], 0, a) && a < 8 &&
                 parse_number(tokens[2], 0, b) && parse_number(tokens[3], 0, c) && c >= b &&
                 parse_signed(tokens[4], delta))
      c3_deadline(int'(a), int'(b), int'(c), delta);
    else if (tokens[0] == "deadline_check" && tokens.size() == 3 && parse_number(tokens[1], 0, a) && a < 8 &&
             parse_number(tokens[2], 0, b))
      deadline_check(int'(a), int'(b));
    else if (tokens[0] == "deadline_summary" && tokens.size() == 2 && parse_number(tokens[1], 0, a) && a < 8)
      deadline_summary(int'(a));
    else if (tokens[0] == "w1c_race" && tokens.size() == 5 && parse_number(tokens[1], 0, a) && a < 8 &&
                 parse_number(tokens[2], 0, b) && b < 3 && parse_number(tokens[3], 0, c)) begin
      if (tokens[4] == "calibrate") w1c_race(int'(a), int'(b), int'(c), 1, 0);
      else if (parse_signed(tokens[4], delta)) w1c_race(int'(a), int'(b), int'(c), 0, int'(delta));
      else understood = 0;
    end else if (tokens[0] == "abort_at" && tokens.size() >= 6 && parse_number(tokens[1], 0, a) && a < 8 &&
                 (tokens[2] == "-" || parse_number(tokens[2], 0, b)) && parse_number(tokens[3], 0, c) &&
                 parse_number(tokens[4], 0, d)) begin
      cond_index.delete();
      cond_state.delete();
      for (int k = 5; k < tokens.size(); k++) begin
        int cell_index;
        int unsigned index, state;
        if (!parse_cond(tokens[k], 0, cell_index, index, state) || state == 4) begin
          understood = 0;
          return;
        end
        cond_index.push_back(index);
        cond_state.push_back(state);
      end
      abort_at(int'(a), tokens[2] != "-", int'(b), int'(c), d);
    end else if (tokens[0] == "reach" && tokens.size() >= 3) begin
      reach_arm(tokens, understood);
    end else if (tokens[0] == "hold" && tokens.size() == 3 && parse_number(tokens[1], 1, a) &&
                 parse_number(tokens[2], 1, b) && b >= a) begin
      u_mem.arm_hold(a, b);
    end else if (tokens[0] == "release" && tokens.size() == 2 && parse_number(tokens[1], 1, a)) begin
      u_mem.release_hold(a);
    end else if (tokens[0] == "await_held" && (tokens.size() == 3 || tokens.size() == 4) &&
                 parse_number(tokens[1], 1, a) && parse_number(tokens[2], 0, b)) begin
      c = 1;
      if (tokens.size() == 4 && !(parse_number(tokens[3], 0, c) && c >= 1)) understood = 0;
      else await_held(a, b, int'(c));
    end else if (tokens[0] == "await_delivered" && tokens.size() == 3 && parse_number(tokens[1], 1, a) &&
                 parse_number(tokens[2], 0, b)) begin
      await_delivered(a, b);
    end else if (tokens[0] == "release_spaced" && tokens.size() == 4 && parse_number(tokens[1], 0, a) && a >= 1 &&
                 parse_number(tokens[2], 1, b) && parse_number(tokens[3], 1, c)) begin
      release_spaced(int'(a), b, c);
    end else if (tokens[0] == "write_read_summary" && tokens.size() == 1) begin
      $display("NOTE %s: write and read pairs with the read first %0d, at the same edge %0d, the write first %0d",
               case_name, write_read_read_first, write_read_same_edge, write_read_write_first);
      if (write_read_same_edge == 0 || write_read_read_first == 0 || write_read_write_first == 0)
        error($sformatf("host.txt line %0d: the write and read pairs did not meet in all three orders", host_line));
    end else if (tokens[0] == "freeze" && tokens.size() == 3 && parse_number(tokens[1], 0, a) && a < 8 &&
                 parse_number(tokens[2], 0, b)) begin
      race_frozen[ring_entry(int'(a), int'(b))] = 1;
    end else if (tokens[0] == "tiles_written" && tokens.size() == 3 && parse_number(tokens[1], 0, a) && a < 8 &&
                 parse_number(tokens[2], 0, b)) begin
      tiles_written(int'(a), int'(b));
    end else if (tokens[0] == "identical" && tokens.size() == 4 && parse_number(tokens[1], 1, a) &&
                 parse_number(tokens[2], 1, b) && parse_number(tokens[3], 0, c) && c > 0) begin
      d = differing_bytes(a, b, c);
      $display("NOTE %s: %0d of %0d bytes differ between %010h and %010h", case_name, d, c, a, b);
      if (d != 0)
        error($sformatf("host.txt line %0d: %0d of %0d bytes differ between %010h and %010h", host_line, d, c, a, b));
    end else if (tokens[0] == "unwritten" && tokens.size() == 3 && parse_number(tokens[1], 1, a) &&
                 parse_number(tokens[2], 1, b) && b >= a) begin
      unwritten(a, b);
    end else if (tokens[0] == "doorbells" && tokens.size() >= 4 && tokens.size() % 2 == 0 &&
             parse_number(tokens[1], 0, a))
      doorbells(tokens, int'(a), understood);
    else if (tokens[0] == "park_progress" && tokens.size() == 2 && parse_number(tokens[1], 0, a) && a > 0) begin
`ifndef DL_LAS_PARK_PROBES
      error($sformatf("host.txt line %0d: this build has no dl_las park probes", host_line));
`endif
      park_progress_on = 1;
      park_stall_limit = a;
    end else if (tokens[0] == "await_state" && tokens.size() == 3 && parse_number(tokens[2], 0, b)) begin
      int cell_index;
      int unsigned index, state;
      if (parse_cond(tokens[1], 1, cell_index, index, state)) await_state(cell_index, index, state, b);
      else understood = 0;
    end else if (tokens[0] == "kill_latency" && tokens.size() == 2 && parse_number(tokens[1], 0, a) && a >= 1)
      race_kill_latency = a;
    else if (tokens[0] == "event_gap" && tokens.size() == 4 && parse_event(tokens[1], kind, cell_index, index, tile) &&
             parse_event(tokens[2], kind, cell_index, index, tile) && parse_number(tokens[3], 0, a))
      event_gap(tokens[1], tokens[2], a);
    else if (tokens[0] == "abort_after" && tokens.size() == 5 && parse_number(tokens[1], 0, a) && a < 8 &&
             parse_event(tokens[2], kind, cell_index, index, tile) && parse_signed(tokens[3], delta) &&
             parse_number(tokens[4], 0, b))
      abort_after(int'(a), tokens[2], delta, b);
    else if (tokens[0] == "write_apart" && tokens.size() == 5 && parse_number(tokens[1], 1, a) &&
             parse_number(tokens[2], 1, b) && parse_number(tokens[3], 1, c) && parse_signed(tokens[4], delta))
      write_apart(12'(a), 32'(b), 32'(c), int'(delta));
    else if (tokens[0] == "write_held" && tokens.size() == 5 && parse_number(tokens[1], 1, a) &&
             parse_number(tokens[2], 1, b) && parse_number(tokens[3], 1, c) && parse_number(tokens[4], 0, d) &&
             d >= 8)
      write_held(12'(a), 32'(b), 32'(c), int'(d));
    else if (tokens[0] == "read_held" && tokens.size() == 5 && parse_number(tokens[1], 1, a) &&
             parse_number(tokens[2], 1, b) && parse_number(tokens[3], 1, c) && parse_number(tokens[4], 0, d) &&
             d >= 8)
      read_held(12'(a), 32'(b), 32'(c), int'(d));
    else if (tokens[0] == "reset_requests" && tokens.size() == 7 && (tokens[1] == "reset" || tokens[1] == "block") &&
             parse_number(tokens[2], 0, a) && a >= 1 && parse_number(tokens[3], 1, b) &&
             parse_number(tokens[4], 1, c) && parse_number(tokens[5], 1, d) && parse_number(tokens[6], 1, e))
      reset_requests(tokens[1] == "block", int'(a), 12'(b), 32'(c), 12'(d), 32'(e));
    else if (tokens[0] == "reset_held" && tokens.size() == 6 && (tokens[1] == "reset" || tokens[1] == "block") &&
             parse_number(tokens[2], 0, a) && a >= 1 && parse_number(tokens[3], 1, b) &&
             parse_number(tokens[4], 1, c) && parse_number(tokens[5], 1, d))
      reset_held(tokens[1] == "block", int'(a), 12'(b), 32'(c), 32'(d));
    else if (tokens[0] == "reset_half" && tokens.size() == 6 && (tokens[1] == "reset" || tokens[1] == "block") &&
             parse_number(tokens[2], 0, a) && a >= 1 && (tokens[3] == "aw" || tokens[3] == "w") &&
             parse_number(tokens[4], 1, b) && parse_number(tokens[5], 1, c))
      reset_half(tokens[1] == "block", int'(a), tokens[3] == "aw", 12'(b), 32'(c));
    else if (tokens[0] == "irq_follow" && tokens.size() == 6 && parse_number(tokens[1], 0, a) && a < 8 &&
             parse_number(tokens[2], 1, b) && parse_number(tokens[3], 1, c) && parse_number(tokens[4], 0, d) &&
             d < 2 && parse_number(tokens[5], 0, e) && e < 2)
      irq_follow(int'(a), 12'(b), 32'(c), d[0], e[0]);
    else if (tokens[0] == "write_read_other" && tokens.size() == 7 && parse_number(tokens[1], 1, a) &&
             parse_number(tokens[2], 1, b) && parse_number(tokens[3], 1, c) && parse_number(tokens[4], 1, d) &&
             parse_number(tokens[5], 1, e) && parse_number(tokens[6], 0, f))
      write_read(12'(a), 32'(b), 32'(d), int'(f), 12'(c), 32'(e));
    else if (tokens[0] == "first_reads" && tokens.size() == 3 && parse_number(tokens[1], 0, a) && a < 8 &&
             parse_number(tokens[2], 0, b))
      first_reads(int'(a), b);
    else if (tokens[0] == "write_at_beat" && tokens.size() == 5 && parse_number(tokens[1], 1, a) &&
             parse_number(tokens[2], 0, b) && parse_number(tokens[3], 1, c) && parse_number(tokens[4], 1, d))
      write_at_beat(a, int'(b), 12'(c), 32'(d));
    else if (tokens[0] == "fetched_by_write" && tokens.size() == 3 && parse_number(tokens[1], 0, a) && a < 8 &&
             parse_number(tokens[2], 0, b))
      fetched_by_write(int'(a), int'(b));
    else if (tokens[0] == "fetch_gap" && tokens.size() == 3 && parse_number(tokens[1], 0, a) && a < 8 &&
             parse_number(tokens[2], 0, b))
      fetch_gap(int'(a), int'(b));
    else if (tokens[0] == "read_after_write" && tokens.size() == 6 && parse_number(tokens[1], 1, a) &&
             parse_number(tokens[2], 1, b) && parse_number(tokens[3], 1, c) && parse_number(tokens[4], 1, d) &&
             parse_number(tokens[5], 0, e))
      read_after_write(12'(a), 32'(b), 12'(c), 32'(d), int'(e));
    else if (tokens[0] == "c3_bound" && tokens.size() == 4 && parse_number(tokens[1], 0, a) && a < 8 &&
             parse_number(tokens[2], 0, b) && parse_number(tokens[3], 0, c))
      c3_bound(int'(a), int'(b), int'(c));
    else if (tokens[0] == "record_age" && tokens.size() == 5 && parse_number(tokens[1], 0, a) && a < 8 &&
             parse_number(tokens[2], 0, b) && parse_number(tokens[3], 0, c) && parse_number(tokens[4], 0, d))
      record_age(int'(a), int'(b), c, d);
    else understood = 0;
  endtask
