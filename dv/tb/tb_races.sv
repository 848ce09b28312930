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

  // First descriptor and H reads of each cell since its last doorbell
  longint unsigned desc_read_at[8];
  longint unsigned h_read_at[8];

  // Write latency of the host in fixed timing, from the call to the seen edge
  longint unsigned race_write_latency = 0;
  longint unsigned race_delay[8][3];

  always @(posedge clk) begin
    irq_q <= irq;
    race_bvalid_q <= s_axil_bvalid;
    if (!rst_n) begin
      foreach (race_read_open[i]) race_read_open[i] <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) race_aw_addr <= s_axil_awaddr;
      if (s_axil_bvalid && !race_bvalid_q) begin
        race_write_seen <= cycle;
        if (race_aw_addr >= 12'h100 && race_aw_addr < 12'h500 && race_aw_addr[6:0] == 7'h2C) begin
          doorbell_edge[(race_aw_addr-12'h100)>>7] <= cycle;
          desc_read_at[(race_aw_addr-12'h100)>>7] <= 0;
          h_read_at[(race_aw_addr-12'h100)>>7] <= 0;
        end
      end
      for (int c = 0; c < 8; c++) if (irq[c] && !irq_q[c]) irq_rise[c] <= cycle;
      if (m_axi_arvalid && m_axi_arready) begin
        race_read_addr[m_axi_arid] <= m_axi_araddr;
        race_read_open[m_axi_arid] <= 1;
        foreach (jobs[i]) begin
          if (!jobs[i].closed && inside_span(m_axi_araddr, m_axi_araddr + (longint'(m_axi_arlen) + 1) * 64 - 1,
                                             jobs[i].in_base[0], jobs[i].in_len[0]))
            race_iq_bytes[jobs[i].ring_addr] += (longint'(m_axi_arlen) + 1) * 64;
          if (!jobs[i].closed && h_read_at[jobs[i].cell_index] == 0 &&
              inside_span(m_axi_araddr, m_axi_araddr, jobs[i].in_base[1], jobs[i].in_len[1]))
            h_read_at[jobs[i].cell_index] <= cycle;
        end
        for (int c = 0; c < 8; c++)
          if (ring_set[c] && desc_read_at[c] == 0 && m_axi_araddr >= dring_base[c] &&
              m_axi_araddr < dring_base[c] + 64 * dring_size[c])
            desc_read_at[c] <= cycle;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (read_owner[m_axi_rid].kind == OWNER_DESCRIPTOR && m_axi_rresp == 2'b00) begin
          race_desc[read_owner[m_axi_rid].first] = m_axi_rdata;
          race_iq_bytes[read_owner[m_axi_rid].first] = 0;
        end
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

  // Abort conditions as ring index and wanted state: 1 fetched, 2 admitting, 3 every IQ byte
  // requested, 5 fetch open
  int unsigned cond_index[$];
  int unsigned cond_state[$];

  function automatic bit cond_holds(int cell_index, int k);
    longint unsigned addr = ring_entry(cell_index, cond_index[k]);
    if (cond_state[k] == 5) return fetch_open(addr);
    return job_state(cell_index, addr) == cond_state[k];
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
  task automatic abort_at(int cell_index, int unsigned prod, int unsigned gap, longint unsigned limit);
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
    timed_write(cell_reg(cell_index, 'h2C), prod, doorbell_seen_at);
    $display("NOTE %s: abort at cycle %0d with %s, doorbell %0d cycles later", case_name, abort_seen, now,
             doorbell_seen_at - abort_seen);

    // The conditions must still hold one cycle after the abort took effect. A fetch that
    // returned in that cycle was still open at the abort.
    foreach (cond_index[k])
      if (!cond_holds(cell_index, k) && !(cond_state[k] == 5 &&
                                          job_state(cell_index, ring_entry(cell_index, cond_index[k])) == 1))
        error($sformatf("host.txt line %0d: state left during the abort write: %s", host_line,
                        abort_state(cell_index)));
    if (doorbell_seen_at - abort_seen > gap)
      error($sformatf("host.txt line %0d: doorbell %0d cycles after the abort, more than %0d", host_line,
                      doorbell_seen_at - abort_seen, gap));
  endtask

  // W1C write of IRQ_STATUS[bit] aimed at the cycle of the event that sets it. Bit 2 counts from
  // the doorbell this action writes, bit 0 from the write response of the next completion record.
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
    if (bit_index == 2) ref_cycle = doorbell_edge[cell_index];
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

  task automatic c3_deadline(int cell_index, int unsigned first, int unsigned last, longint delta);
    longint unsigned youngest = 0;
    for (int unsigned index = first; index <= last; index++) begin
      logic [255:0] record = record_at(cell_index, index);
      if (index == first || record[96+:32] < youngest) youngest = record[96+:32];
    end
    deadline_written[cell_index] = longint'(youngest) + delta;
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

  function automatic bit parse_signed(string token, output longint value);
    longint unsigned magnitude;
    bit negative = token.len() > 1 && token[0] == "-";
    if (!parse_number(negative ? token.substr(1, token.len() - 1) : token, 0, magnitude)) return 0;
    value = negative ? -longint'(magnitude) : longint'(magnitude);
    return 1;
  endfunction

  task automatic race_action(string tokens[$], output bit understood);
    longint unsigned a, b, c, d, e;
    longint delta;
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
                 parse_number(tokens[2], 0, b) && parse_number(tokens[3], 0, c) && parse_number(tokens[4], 0, d)) begin
      cond_index.delete();
      cond_state.delete();
      for (int k = 5; k < tokens.size(); k++) begin
        int colon = -1;
        string name;
        for (int i = 0; i < tokens[k].len(); i++) if (tokens[k][i] == ":") colon = i;
        name = (colon > 0) ? tokens[k].substr(colon + 1, tokens[k].len() - 1) : "";
        if (colon <= 0 || !parse_number(tokens[k].substr(0, colon - 1), 0, e) ||
            !(name == "fetched" || name == "admitting" || name == "draining" || name == "fetch_open")) begin
          understood = 0;
          return;
        end
        cond_index.push_back(int'(e));
        cond_state.push_back(name == "fetched" ? 1 : name == "admitting" ? 2 : name == "draining" ? 3 : 5);
      end
      abort_at(int'(a), int'(b), int'(c), d);
    end else if (tokens[0] == "doorbells" && tokens.size() >= 4 && tokens.size() % 2 == 0 &&
             parse_number(tokens[1], 0, a))
      doorbells(tokens, int'(a), understood);
    else if (tokens[0] == "first_reads" && tokens.size() == 3 && parse_number(tokens[1], 0, a) && a < 8 &&
             parse_number(tokens[2], 0, b))
      first_reads(int'(a), b);
    else understood = 0;
  endtask
