// Bound checkers of dl_las: stream handshakes, block slot use, budget pool and search invariants
`include "dl_defs.vh"

module dl_las_checker #(
    parameter int N_LAYERS = 16,
    parameter int N_LANES  = 2 * N_LAYERS
) (
    input logic clk,
    input logic rst_n,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,
    input logic kill_valid_reg,
    input logic [`DL_JOB_W-1:0] kill_job_reg,
    input logic budget_valid,
    input logic [`DL_JOB_W-1:0] budget_job,

    input logic [`DL_CAP_W-1:0] in_cap_reg,
    input logic park_valid,
    input logic [`DL_JOB_W-1:0] park_job,
    input logic resolve_valid,
    input logic [`DL_JOB_W-1:0] resolve_job,
    input logic [`DL_ITERS_W-1:0] resolve_allowance,
    input logic [`DL_NJOBS-1:0] early_leave,
    input logic hold_valid,

    input logic lcf_valid,
    input logic [`DL_SLOT_W-1:0] lcf_slot,

    input logic mre_valid,
    input logic mre_ready,
    input logic [`DL_JOB_W-1:0] mre_job,
    input logic [`DL_SLOT_W-1:0] mre_slot,
    input logic [`DL_TAG_W-1:0] mre_tag,
    input logic [`DL_RE_W-1:0] mre_re,
    input logic mre_last_of_block,
    input logic [N_LANES*`DL_Z_W-1:0] mre_z,
    input logic [N_LANES*`DL_D_W-1:0] mre_d,
    input logic [N_LANES*`DL_X_W-1:0] mre_x,

    input logic lre_valid,
    input logic lre_ready,
    input logic [`DL_JOB_W-1:0] lre_job,
    input logic [`DL_SLOT_W-1:0] lre_slot,
    input logic [`DL_TAG_W-1:0] lre_tag,
    input logic [`DL_RE_W-1:0] lre_re,
    input logic lre_last_of_block,
    input logic [N_LANES*`DL_Z_W-1:0] lre_z,
    input logic [N_LANES*`DL_D_W-1:0] lre_d,
    input logic [`DL_ITERS_W-1:0] lre_iters,
    input logic lre_searched,
    input logic lre_degraded
);

  localparam int N_SLOTS = `DL_NBLOCK_SLOTS;

  // An RE of a killed job may leave the dl_las input in the kill cycle or the
  // cycle after, because dl_mf registers the kill on entry and masks its output
  // one cycle late. dl_las drops it either way.
  wire mre_killed = kill_valid && (kill_job == mre_job);
  wire mre_withdrawn = mre_killed || (kill_valid_reg && (kill_job_reg == mre_job));
  wire lre_killed = kill_valid_reg && (kill_job_reg == lre_job);

  // Handshakes: valid holds and the payload is stable until ready, unless the
  // job is killed
  property held(logic valid, logic ready, logic killed, logic [2047:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> killed || (valid && $stable(
        payload
    ));
  endproperty

  a_mre_held :
  assert property (held(
      mre_valid,
      mre_ready,
      mre_withdrawn,
      2048'({
        mre_job, mre_slot, mre_tag, mre_re, mre_last_of_block
      })
  ));
  a_mre_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) mre_valid && !mre_ready |=>
      mre_withdrawn || $stable(
      {mre_z, mre_d, mre_x}
  ));
  a_lre_held :
  assert property (held(
      lre_valid,
      lre_ready,
      lre_killed,
      2048'({
        lre_job, lre_slot, lre_tag, lre_re, lre_last_of_block, lre_iters, lre_searched, lre_degraded
      })
  ));
  a_lre_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) lre_valid && !lre_ready |=>
      lre_killed || $stable(
      {lre_z, lre_d}
  ));
  a_lre_flags :
  assert property (@(posedge clk) disable iff (!rst_n) lre_valid |-> !(lre_searched && lre_degraded));

  // Block slots: REs of each slot resident dl_las
  int resident[N_SLOTS];
  logic last_seen[N_SLOTS];
  logic [`DL_JOB_W-1:0] slot_job[N_SLOTS];

  wire enter = mre_valid && mre_ready && !mre_killed;
  wire leave = lre_valid && lre_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        resident[s]  <= 0;
        last_seen[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < N_SLOTS; s++) begin
        if (kill_valid && slot_job[s] == kill_job && !(enter && mre_slot == `DL_SLOT_W'(s))) begin
          resident[s]  <= 0;
          last_seen[s] <= 1'b0;
        end else begin
          resident[s] <= resident[s] + int'(enter && mre_slot == `DL_SLOT_W'(s)) - int'(leave && lre_slot == `DL_SLOT_W'(s));
          if (enter && mre_slot == `DL_SLOT_W'(s) && mre_last_of_block) last_seen[s] <= 1'b1;
          else if (leave && lre_slot == `DL_SLOT_W'(s) && lre_last_of_block) last_seen[s] <= 1'b0;
        end
      end
      if (enter) slot_job[mre_slot] <= mre_job;
    end
  end

  a_slot_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n) lcf_valid |-> resident[lcf_slot] == 0);
  a_last_is_last :
  assert property (@(posedge clk) disable iff (!rst_n) leave && lre_last_of_block |->
      last_seen[lre_slot] && resident[lre_slot] == 1);
  a_last_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n) leave && !lre_last_of_block |->
      !(last_seen[lre_slot] && resident[lre_slot] == 1));

  // No budget of a job meets its kill, in the cycle of the broadcast or in
  // the next, when the pool takes the registered kill. The pool proof assumes
  // this. dl_jobq withdraws a killed job's blocks from the cycle it marks
  // the job, ahead of the broadcast, and a new job in the slot needs its
  // descriptor fetched first.
  a_budget_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    budget_valid |-> !(kill_valid && kill_job == budget_job) &&
        !(kill_valid_reg && kill_job_reg == budget_job));

  // The oldest parked RE of a job gets its allowance or leaves converged
  // within 32 x cap + 320 cycles of becoming the oldest, and an RE held at the
  // input is taken within the same bound, not counting cycles in which dl_soft
  // holds off a result. The allowance broadcast is seen one cycle after the
  // pool's decision, and an early leave when the pool takes it.
  localparam int N_JOBS = `DL_NJOBS;

  int parked[N_JOBS];
  int park_cap[N_JOBS];
  int oldest_cycles[N_JOBS];
  int hold_cycles;
  wire soft_stall = lre_valid && !lre_ready;

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JOBS; j++) begin
      if (!rst_n || (kill_valid_reg && kill_job_reg == `DL_JOB_W'(j))) begin
        parked[j] <= 0;
        oldest_cycles[j] <= 0;
      end else begin
        parked[j] <= parked[j] + int'(park_valid && park_job == `DL_JOB_W'(j))
            - int'(resolve_valid && resolve_job == `DL_JOB_W'(j)) - int'(early_leave[j]);
        if (parked[j] == 0 || (resolve_valid && resolve_job == `DL_JOB_W'(j)) || early_leave[j])
          oldest_cycles[j] <= 0;
        else if (!soft_stall) oldest_cycles[j] <= oldest_cycles[j] + 1;
      end
      if (park_valid && park_job == `DL_JOB_W'(j)) park_cap[j] <= int'(in_cap_reg);
    end
    if (!rst_n || !hold_valid) hold_cycles <= 0;
    else if (!soft_stall) hold_cycles <= hold_cycles + 1;
  end

  logic oldest_ok;

  always_comb begin
    oldest_ok = 1'b1;
    for (int j = 0; j < N_JOBS; j++) begin
      if (oldest_cycles[j] > 32 * park_cap[j] + 320) oldest_ok = 1'b0;
    end
  end

  a_early_not_decided :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_valid |-> !early_leave[resolve_job]);
  a_resolve_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_valid |->
      parked[resolve_job] > 0 && int'(resolve_allowance) <= park_cap[resolve_job]);
  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) oldest_ok);
  a_hold_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) hold_cycles <= 32 * int'(in_cap_reg) + 320);

  // Holds at the input since the last reset, reported at the end of a run
  // that had any
  int hold_count;
  int hold_longest;
  logic hold_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= 0;
      hold_longest <= 0;
      hold_seen <= 1'b0;
    end else begin
      hold_seen <= hold_valid;
      if (hold_valid && !hold_seen) hold_count <= hold_count + 1;
      if (hold_cycles > hold_longest) hold_longest <= hold_cycles;
    end
  end

  final begin
    if (hold_count != 0) begin
      $display("NOTE dl_las: %0d REs held at the input for their job's parking limit, longest %0d cycles",
               hold_count, hold_longest);
    end
  end

endmodule

// Budget pool: a shadow of every job's budget, iterations used and
// allowances out, kept from the pool's own inputs. It is kept in this file
// beside the unit checker it belongs to.
/* verilator lint_off DECLFILENAME */
module dl_las_pool_checker #(
    parameter int N_ENGINES = 4,
    parameter int N_JOBS = `DL_NJOBS,
    parameter int PARK_MAX = 32,
    parameter int SEQ_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic budget_valid,
    input logic [`DL_JOB_W-1:0] budget_job,
    input logic [`DL_BUDGET_W-1:0] budget_iters,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,
    input logic [`DL_JOB_W-1:0] query_job_next,
    input logic [`DL_CAP_W-1:0] query_cap_next,
    input logic [`DL_ITERS_W-1:0] query_allowance,
    input logic query_park,
    input logic query_hold,
    input logic [SEQ_W-1:0] query_seq,
    input logic take_valid,
    input logic [`DL_JOB_W-1:0] take_job,
    input logic [`DL_ITERS_W-1:0] take_allowance,
    input logic park_valid,
    input logic [`DL_JOB_W-1:0] park_job,
    input logic [`DL_CAP_W-1:0] park_cap,
    input logic [`DL_ITERS_W-1:0] park_limit,
    input logic resolve_valid,
    input logic resolve_final,
    input logic [`DL_JOB_W-1:0] resolve_job,
    input logic [SEQ_W-1:0] resolve_seq,
    input logic [`DL_ITERS_W-1:0] resolve_allowance,
    input logic credit_valid,
    input logic [`DL_JOB_W-1:0] credit_job,
    input logic [`DL_ITERS_W-1:0] credit_allowance,
    input logic [`DL_ITERS_W-1:0] credit_iters,
    input logic [N_ENGINES-1:0] leave_valid,
    input logic [N_ENGINES*`DL_JOB_W-1:0] leave_job,
    input logic [N_ENGINES*SEQ_W-1:0] leave_seq,
    input logic [N_ENGINES*`DL_ITERS_W-1:0] leave_iters,
    input logic [N_JOBS-1:0] early_leave
);

  // Shadow of every job, with a credit or a leave counted when it is offered:
  // budget, iterations used, final allowances out, REs searching with one,
  // parked REs, the oldest one's number and its search limit
  longint budget[N_JOBS];
  longint used[N_JOBS];
  longint outstanding[N_JOBS];
  int in_engines[N_JOBS];
  int parked[N_JOBS];
  int head[N_JOBS];
  int cap[N_JOBS];
  int limit[N_JOBS];

  // The query answers for the job and cap that dl_las registers at its input
  logic [`DL_JOB_W-1:0] query_job;
  logic [`DL_CAP_W-1:0] query_cap;

  always_ff @(posedge clk) begin
    query_job <= query_job_next;
    query_cap <= query_cap_next;
  end

  wire decide = resolve_valid && resolve_final;
  wire raise = resolve_valid && !resolve_final;
  wire resolve_take = decide && resolve_allowance != 0;

  // Leaves offered this cycle, one per job at most. One that meets the
  // decision of its RE in the same cycle settles a final allowance.
  logic [N_JOBS-1:0] leave_now;
  logic [N_JOBS-1:0] leave_met;
  int leave_count[N_JOBS];
  longint leave_k[N_JOBS];
  int leave_s[N_JOBS];

  always_comb begin
    for (int j = 0; j < N_JOBS; j++) begin
      leave_now[j] = 1'b0;
      leave_count[j] = 0;
      leave_k[j] = 0;
      leave_s[j] = 0;
      for (int e = 0; e < N_ENGINES; e++) begin
        if (leave_valid[e] && leave_job[e*`DL_JOB_W+:`DL_JOB_W] == `DL_JOB_W'(j)) begin
          leave_now[j] = 1'b1;
          leave_count[j]++;
          leave_k[j] = longint'(leave_iters[e*`DL_ITERS_W+:`DL_ITERS_W]);
          leave_s[j] = int'(leave_seq[e*SEQ_W+:SEQ_W]);
        end
      end
      leave_met[j] = leave_now[j] && decide && resolve_job == `DL_JOB_W'(j) &&
          leave_s[j] == int'(resolve_seq);
    end
  end


  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JOBS; j++) begin
      automatic bit took = take_valid && take_job == `DL_JOB_W'(j);
      automatic bit decided = decide && resolve_job == `DL_JOB_W'(j);
      automatic bit raised = raise && resolve_job == `DL_JOB_W'(j);
      automatic bit credited = credit_valid && credit_job == `DL_JOB_W'(j);
      automatic bit parked_in = park_valid && park_job == `DL_JOB_W'(j);
      automatic bit early = leave_now[j] && !leave_met[j];
      if (!rst_n || (kill_valid && kill_job == `DL_JOB_W'(j)) ||
          (budget_valid && budget_job == `DL_JOB_W'(j))) begin
        budget[j] <= (rst_n && budget_valid && budget_job == `DL_JOB_W'(j)) ? longint'(budget_iters) : 0;
        used[j] <= 0;
        outstanding[j] <= 0;
        in_engines[j] <= 0;
        parked[j] <= 0;
        head[j] <= 0;
        limit[j] <= 0;
      end else begin
        used[j] <= used[j] + (credited ? longint'(credit_iters) : 0) + (leave_now[j] ? leave_k[j] : 0);
        outstanding[j] <= outstanding[j] + (took ? longint'(take_allowance) : 0)
            + ((decided && resolve_take && !leave_met[j]) ? longint'(resolve_allowance) : 0)
            - (credited ? longint'(credit_allowance) : 0);
        in_engines[j] <= in_engines[j] + int'(took) + int'(decided && resolve_take && !leave_met[j])
            - int'(credited);
        parked[j] <= parked[j] + int'(parked_in) - int'(decided) - int'(early);
        head[j] <= head[j] + int'(decided) + int'(early);
        if (decided || early) limit[j] <= 0;
        else if (raised) limit[j] <= int'(resolve_allowance);
        else if (parked_in && parked[j] == 0) limit[j] <= int'(park_limit);
        if (parked_in) cap[j] <= int'(park_cap);
      end
    end
  end

  // The pool takes a credit and a leave one cycle after they are offered. A
  // job counts as loaded from its budget until its kill, unless a credit met
  // the load.
  logic [N_JOBS-1:0] loaded;
  logic credit_last;
  logic [`DL_JOB_W-1:0] credit_last_job;
  longint refund_last;
  longint iters_last;
  logic [N_JOBS-1:0] early_last;
  logic [N_JOBS-1:0] met_last;
  longint leave_k_last[N_JOBS];
  longint met_allowance_last;
  int limit_last[N_JOBS];

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JOBS; j++) begin
      automatic bit gone = (kill_valid && kill_job == `DL_JOB_W'(j)) ||
          (budget_valid && budget_job == `DL_JOB_W'(j));
      if (!rst_n || (kill_valid && kill_job == `DL_JOB_W'(j))) loaded[j] <= 1'b0;
      else if (budget_valid && budget_job == `DL_JOB_W'(j))
        loaded[j] <= !(credit_valid && credit_job == `DL_JOB_W'(j)) && !leave_now[j];
      early_last[j] <= rst_n && !gone && leave_now[j] && !leave_met[j];
      met_last[j] <= rst_n && !gone && leave_met[j];
      leave_k_last[j] <= leave_k[j];
      limit_last[j] <= (raise && resolve_job == `DL_JOB_W'(j)) ? int'(resolve_allowance) : limit[j];
    end
    credit_last <= rst_n && credit_valid && !(kill_valid && kill_job == credit_job) &&
        !(budget_valid && budget_job == credit_job);
    credit_last_job <= credit_job;
    refund_last <= longint'(credit_allowance) - longint'(credit_iters);
    iters_last <= longint'(credit_iters);
    met_allowance_last <= longint'(resolve_allowance);
  end

  // What the pool sees of a job: slack, REs searching with a final
  // allowance, the bound on what is left (budget less the iterations used and
  // one per such RE), parked REs and the search limit of the oldest
  function automatic bit pending(logic [`DL_JOB_W-1:0] j);
    return early_last[j] || met_last[j];
  endfunction

  function automatic longint seen_slack(logic [`DL_JOB_W-1:0] j);
    return budget[j] - used[j] - outstanding[j] -
        ((credit_last && credit_last_job == j) ? refund_last : 0) +
        (pending(j) ? leave_k_last[j] : 0) - (met_last[j] ? met_allowance_last : 0);
  endfunction

  function automatic int seen_engines(logic [`DL_JOB_W-1:0] j);
    return in_engines[j] + int'(credit_last && credit_last_job == j) + int'(met_last[j]);
  endfunction

  function automatic longint seen_bound(logic [`DL_JOB_W-1:0] j);
    return budget[j] - used[j] - longint'(in_engines[j]) +
        ((credit_last && credit_last_job == j) ? iters_last - 1 : 0) +
        (pending(j) ? leave_k_last[j] - longint'(met_last[j]) : 0);
  endfunction

  function automatic int seen_parked(logic [`DL_JOB_W-1:0] j);
    return parked[j] + int'(early_last[j]);
  endfunction

  function automatic int seen_limit(logic [`DL_JOB_W-1:0] j);
    return early_last[j] ? limit_last[j] : limit[j];
  endfunction

  // Allowance by the rules: the cap, the exact slack or 0, or none yet
  function automatic bit decided(logic [`DL_JOB_W-1:0] j, longint c, int ahead, output longint allowance);
    if (ahead == 0 && seen_slack(j) >= c) allowance = c;
    else if (ahead == 0 && seen_engines(j) == 0) allowance = seen_slack(j);
    else if (seen_bound(j) <= longint'(ahead)) allowance = 0;
    else begin
      allowance = -1;
      return 0;
    end
    return 1;
  endfunction

  logic [`DL_JOB_W-1:0] q;
  logic query_decided;
  longint query_expect;
  logic [N_JOBS-1:0] head_ready;
  logic [N_JOBS-1:0] head_raise;
  longint head_expect[N_JOBS];

  always_comb begin
    q = query_job;
    query_decided = decided(query_job, longint'(query_cap), seen_parked(q), query_expect);
    for (int j = 0; j < N_JOBS; j++) begin
      logic head_decided;
      logic open;
      head_decided = decided(`DL_JOB_W'(j), longint'(cap[j]), 0, head_expect[j]);
      open = loaded[j] && seen_parked(`DL_JOB_W'(j)) > 0 && !pending(`DL_JOB_W'(j)) &&
          !(kill_valid && kill_job == `DL_JOB_W'(j)) && !(budget_valid && budget_job == `DL_JOB_W'(j));
      head_ready[j] = open && head_decided;
      head_raise[j] = open && !head_decided && seen_slack(`DL_JOB_W'(j)) > longint'(seen_limit(`DL_JOB_W'(j)));
    end
  end

  a_take_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |->
      take_job == query_job && take_allowance != 0 && take_allowance <= query_cap);
  a_take_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |->
      used[take_job] + outstanding[take_job] + longint'(take_allowance) <= budget[take_job]);
  a_short_take_exact :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid && take_allowance < query_cap |->
      in_engines[take_job] == 0 && parked[take_job] == 0 &&
      longint'(take_allowance) == budget[take_job] - used[take_job]);

  // An RE is decided exactly when a rule holds, is parked otherwise while its
  // job has room, and held beyond that. A parked RE with none of its job
  // parked ahead searches up to the slack, and any other parked RE waits.
  a_wait_exact :
  assert property (@(posedge clk) disable iff (!rst_n) loaded[query_job] |->
      query_park == (!query_decided && seen_parked(q) < PARK_MAX) &&
      query_hold == (!query_decided && seen_parked(q) >= PARK_MAX));
  a_allowance_exact :
  assert property (@(posedge clk) disable iff (!rst_n) loaded[query_job] && query_decided |->
      longint'(query_allowance) == query_expect);
  a_limit_exact :
  assert property (@(posedge clk) disable iff (!rst_n) loaded[query_job] && query_park |->
      longint'(query_allowance) == ((seen_parked(q) == 0) ? seen_slack(q) : 0));
  a_seq :
  assert property (@(posedge clk) disable iff (!rst_n) loaded[query_job] |->
      query_seq == SEQ_W'(head[q] + parked[q]));
  a_park_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) park_valid |->
      query_park && park_job == query_job && park_limit == query_allowance &&
      seen_parked(park_job) < PARK_MAX);

  // The search limit never reaches into what earlier REs may still use
  a_limit_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      (park_valid && parked[park_job] == 0 |->
       used[park_job] + outstanding[park_job] + longint'(park_limit) <= budget[park_job]) and
      (raise |-> used[resolve_job] + outstanding[resolve_job] + longint'(resolve_allowance) <=
       budget[resolve_job]));

  // A zero allowance leaves nothing that the REs ahead could fail to use. With no RE at the
  // input, the query fields keep whatever they last held, from reset on a cap of 0, which no RE
  // carries and which the cap rule would answer with 0, so a cap of 0 is left out.
  a_zero_sound :
  assert property (@(posedge clk) disable iff (!rst_n) loaded[query_job] && query_decided && query_cap != 0 &&
      query_allowance == 0 |-> budget[q] - used[q] - longint'(in_engines[q]) <= longint'(parked[q]));

  // The oldest parked RE of the lowest job that can be decided is decided,
  // and only when none can be, that of the lowest job with more slack than
  // its limit has the limit raised to the slack
  logic resolve_first;

  always_comb begin
    resolve_first = 1'b1;
    for (int j = 0; j < N_JOBS; j++) begin
      if (head_ready[j] && (!decide || j < int'(resolve_job))) resolve_first = 1'b0;
      if (head_raise[j] && (!resolve_valid || (raise && j < int'(resolve_job)))) resolve_first = 1'b0;
    end
  end

  a_resolve_first :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_first);
  a_resolve_exact :
  assert property (@(posedge clk) disable iff (!rst_n) decide |->
      head_ready[resolve_job] && resolve_seq == SEQ_W'(head[resolve_job]) &&
      longint'(resolve_allowance) == head_expect[resolve_job]);
  a_raise_exact :
  assert property (@(posedge clk) disable iff (!rst_n) raise |->
      head_raise[resolve_job] && resolve_seq == SEQ_W'(head[resolve_job]) &&
      longint'(resolve_allowance) == seen_slack(resolve_job));
  a_resolve_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_take |->
      used[resolve_job] + outstanding[resolve_job] + longint'(resolve_allowance) <= budget[resolve_job] &&
      int'(resolve_allowance) >= limit[resolve_job] &&
      (int'(resolve_allowance) == cap[resolve_job] || (in_engines[resolve_job] == 0 &&
       longint'(resolve_allowance) == budget[resolve_job] - used[resolve_job])));

  a_credit_within_allowance :
  assert property (@(posedge clk) disable iff (!rst_n) credit_valid |->
      credit_allowance != 0 && credit_iters != 0 && credit_iters <= credit_allowance &&
      in_engines[credit_job] > 0);

  // A parked RE leaves early only as the oldest of its job, within its limit,
  // and the pool counts it off as the oldest one cycle later
  logic leave_ok;

  always_comb begin
    leave_ok = 1'b1;
    for (int j = 0; j < N_JOBS; j++) begin
      if (leave_count[j] > 1) leave_ok = 1'b0;
      if (leave_now[j] && loaded[j] && !leave_met[j] &&
          (parked[j] == 0 || leave_s[j] != (head[j] & ((1 << SEQ_W) - 1)) || leave_k[j] == 0 ||
           leave_k[j] > longint'(limit[j])))
        leave_ok = 1'b0;
    end
  end

  a_leave_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) leave_ok);

  // Early leaves since the last reset, and those that met their RE's
  // decision, reported at the end of a run that had any
  int leave_total;
  int leave_met_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leave_total <= 0;
      leave_met_total <= 0;
    end else begin
      leave_total <= leave_total + $countones(leave_now);
      leave_met_total <= leave_met_total + $countones(leave_met);
    end
  end

  final begin
    if (leave_total != 0) begin
      $display("NOTE dl_las_pool: %0d parked REs left converged while parked, %0d of them in the cycle their allowance was decided",
               leave_total, leave_met_total);
    end
  end
  a_early_counted :
  assert property (@(posedge clk) disable iff (!rst_n) early_leave == early_last);

endmodule

// Search invariants of one engine, checked on the engine's own state
module dl_las_engine_checker #(
    parameter int N_LAYERS  = 16,
    parameter int N_LANES   = 2 * N_LAYERS,
    parameter int ST_UPDATE = 13
) (
    input logic clk,
    input logic rst_n,
    input logic cf_g_valid,
    input logic [`DL_SLOT_W-1:0] cf_g_slot,
    input logic [$clog2(N_LAYERS)-1:0] cf_g_col,
    input logic [N_LANES*`DL_GZ_W-1:0] cf_g_data,
    input logic insert,
    input logic [3:0] wb_ctx,
    input logic [3:0] update_ctx,
    input logic [N_LANES*(`DL_Z_W+`DL_D_W)-1:0] buf_state_reg,
    input logic [`DL_SLOT_W-1:0] buf_slot_reg,
    input logic [2*N_LAYERS-1:0] buf_qm_reg,
    input logic [N_LAYERS-1:0] buf_search_reg,
    input logic wb_live,
    input logic emit,
    input logic hold,
    input logic [N_LANES*`DL_Z_W-1:0] wb_z_reg,
    input logic [N_LANES*`DL_D_W-1:0] wb_d_reg,
    input logic update_move_reg,
    input logic [$clog2(N_LANES)-1:0] update_index_reg,
    input logic [N_LANES*(`DL_Z_W+`DL_D_W)-1:0] update_state_reg,
    input logic [ST_UPDATE+1:1] pipe_valid_reg,
    input logic [ST_UPDATE+1:1] pipe_stall_reg,
    input logic [15:0] ctx_parked_reg,
    input logic [`DL_ITERS_W-1:0] ctx_iters_reg[16],
    input logic [`DL_ITERS_W-1:0] ctx_allowance_reg[16],
    input logic leave_valid,
    input logic [`DL_ITERS_W-1:0] leave_iters,
    input logic wb_converged,
    input logic [3:0] wb_ctx_now,
    input logic [N_LANES*(`DL_Z_W+`DL_D_W)-1:0] state_wr_data,
    input logic state_wr_en,
    input logic [N_LANES*(`DL_Z_W+`DL_D_W)-1:0] state_a_data,
    input logic [3:0] lane_in_ctx
);

  localparam int Z_W = `DL_Z_W;
  localparam int D_W = `DL_D_W;
  localparam int GZ_W = `DL_GZ_W;
  localparam int Z_BUS = N_LANES * Z_W;
  localparam int N_SLOTS = `DL_NBLOCK_SLOTS;

  // Shadow of the real G of every slot, from the broadcast
  longint g_shadow[N_SLOTS][N_LANES][N_LANES];

  always_ff @(posedge clk) begin
    if (cf_g_valid) begin
      for (int q = 0; q < N_LANES; q++) begin
        longint v;
        v = longint'($signed(cf_g_data[q*GZ_W+:GZ_W]));
        g_shadow[cf_g_slot][q][int'(cf_g_col)] <= v;
        if (q < N_LAYERS) g_shadow[cf_g_slot][q+N_LAYERS][N_LAYERS+int'(cf_g_col)] <= v;
        else g_shadow[cf_g_slot][q-N_LAYERS][N_LAYERS+int'(cf_g_col)] <= -v;
      end
    end
  end

  // Starting point and layer set of every context
  longint z0[16][N_LANES];
  longint d0[16][N_LANES];
  logic [`DL_SLOT_W-1:0] ctx_slot[16];
  logic [2*N_LAYERS-1:0] ctx_qm[16];
  logic [N_LAYERS-1:0] ctx_search[16];
  logic [N_LANES*(Z_W+D_W)-1:0] written[16];

  always_ff @(posedge clk) begin
    if (insert) begin
      for (int p = 0; p < N_LANES; p++) begin
        z0[wb_ctx][p] <= longint'($signed(buf_state_reg[p*Z_W+:Z_W]));
        d0[wb_ctx][p] <= longint'($signed(buf_state_reg[Z_BUS+p*D_W+:D_W]));
      end
      ctx_slot[wb_ctx] <= buf_slot_reg;
      ctx_qm[wb_ctx] <= buf_qm_reg;
      ctx_search[wb_ctx] <= buf_search_reg;
    end
    if (state_wr_en) written[wb_ctx] <= state_wr_data;
  end

  function automatic longint edge_of(input logic [1:0] qm);
    return (qm == 2'd0) ? 1 : (qm == 2'd1) ? 3 : (qm == 2'd2) ? 7 : 15;
  endfunction

  // After every pass: z = z0 - G (d - d0) exactly, d odd and in the grid on
  // searched coordinates and unchanged elsewhere
  logic invariant_ok;
  logic grid_ok;

  always_comb begin
    invariant_ok = 1'b1;
    grid_ok = 1'b1;
    for (int p = 0; p < N_LANES; p++) begin
      longint expect_z;
      longint d_now;
      d_now = longint'($signed(wb_d_reg[p*D_W+:D_W]));
      expect_z = z0[wb_ctx][p];
      for (int q = 0; q < N_LANES; q++) begin
        expect_z -= g_shadow[ctx_slot[wb_ctx]][p][q] *
            (longint'($signed(wb_d_reg[q*D_W+:D_W])) - d0[wb_ctx][q]);
      end
      if (expect_z != longint'($signed(wb_z_reg[p*Z_W+:Z_W]))) invariant_ok = 1'b0;
      if (ctx_search[wb_ctx][p%N_LAYERS]) begin
        if (d_now % 2 == 0 || d_now > edge_of(
                ctx_qm[wb_ctx][2*(p%N_LAYERS)+:2]
            ) || d_now < -edge_of(
                ctx_qm[wb_ctx][2*(p%N_LAYERS)+:2]
            ))
          grid_ok = 1'b0;
      end else if (d_now != d0[wb_ctx][p]) begin
        grid_ok = 1'b0;
      end
    end
  end

  a_z_exact :
  assert property (@(posedge clk) disable iff (!rst_n) wb_live && (emit || hold) |-> invariant_ok);
  a_d_in_grid :
  assert property (@(posedge clk) disable iff (!rst_n) wb_live && (emit || hold) |-> grid_ok);

  // The accepted move lowers the cost: with lambda the change of d_s, the
  // cost change lambda^2 G_ss - 2 lambda z_s is negative, recomputed from the
  // state the update started from
  logic [N_LANES*(Z_W+D_W)-1:0] before_reg;
  logic [$clog2(N_LANES)-1:0] moved_index_reg;
  logic moved_reg;
  logic [3:0] moved_ctx_reg;
  logic move_ok;

  always_ff @(posedge clk) begin
    before_reg <= update_state_reg;
    moved_index_reg <= update_index_reg;
    moved_reg <= pipe_valid_reg[ST_UPDATE] && update_move_reg;
    moved_ctx_reg <= update_ctx;
  end

  always_comb begin
    longint lambda;
    longint z_s;
    longint g_ss;
    longint d_s;
    longint f;
    longint edge_level;
    int s;
    s = int'(moved_index_reg);
    d_s = longint'($signed(before_reg[Z_BUS+s*D_W+:D_W]));
    lambda = longint'($signed(wb_d_reg[s*D_W+:D_W])) - d_s;
    z_s = longint'($signed(before_reg[s*Z_W+:Z_W]));
    g_ss = g_shadow[ctx_slot[moved_ctx_reg]][s][s];
    f = lambda * lambda * g_ss - 2 * lambda * z_s;
    edge_level = edge_of(ctx_qm[moved_ctx_reg][2*(s%N_LAYERS)+:2]);
    move_ok = (f < 0) && (lambda % 2 == 0) && (lambda != 0) && ctx_search[moved_ctx_reg][s%N_LAYERS] &&
        (d_s + lambda <= edge_level) && (d_s + lambda >= -edge_level);
  end

  a_move_lowers_cost :
  assert property (@(posedge clk) disable iff (!rst_n) moved_reg |-> move_ok);

  // A stalled pass makes no move, a parked RE moves only below its search
  // limit, and it leaves before its allowance only when it has converged
  a_stalled_no_move :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_valid_reg[ST_UPDATE] &&
      pipe_stall_reg[ST_UPDATE] |-> !update_move_reg);
  a_parked_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_valid_reg[ST_UPDATE] &&
      update_move_reg && ctx_parked_reg[update_ctx] |->
      ctx_iters_reg[update_ctx] < ctx_allowance_reg[update_ctx]);
  a_leave_converged :
  assert property (@(posedge clk) disable iff (!rst_n) leave_valid |->
      wb_converged && leave_iters != 0 && leave_iters <= ctx_allowance_reg[wb_ctx_now]);

  // The context store returns what was written
  a_state_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_valid_reg[1] |->
      state_a_data == written[lane_in_ctx]);

endmodule
/* verilator lint_on DECLFILENAME */

bind dl_las dl_las_checker #(
    .N_LAYERS(N_LAYERS),
    .N_LANES (N_LANES)
) u_dl_las_checker (
    .clk(clk),
    .rst_n(rst_n),
    .kill_valid(kill_valid),
    .kill_job(kill_job),
    .kill_valid_reg(kill_valid_reg),
    .kill_job_reg(kill_job_reg),
    .budget_valid(budget_valid),
    .budget_job(budget_job),
    .in_cap_reg(in_cap_reg),
    .park_valid(park_valid),
    .park_job(park_job),
    .resolve_valid(resolve_valid),
    .resolve_job(resolve_job),
    .resolve_allowance(resolve_allowance),
    .early_leave(early_leave),
    .hold_valid(hold_valid),
    .lcf_valid(lcf_valid),
    .lcf_slot(lcf_slot),
    .mre_valid(mre_valid),
    .mre_ready(mre_ready),
    .mre_job(mre_job),
    .mre_slot(mre_slot),
    .mre_tag(mre_tag),
    .mre_re(mre_re),
    .mre_last_of_block(mre_last_of_block),
    .mre_z(mre_z),
    .mre_d(mre_d),
    .mre_x(mre_x),
    .lre_valid(lre_valid),
    .lre_ready(lre_ready),
    .lre_job(lre_job),
    .lre_slot(lre_slot),
    .lre_tag(lre_tag),
    .lre_re(lre_re),
    .lre_last_of_block(lre_last_of_block),
    .lre_z(lre_z),
    .lre_d(lre_d),
    .lre_iters(lre_iters),
    .lre_searched(lre_searched),
    .lre_degraded(lre_degraded)
);

bind dl_las_engine dl_las_engine_checker #(
    .N_LAYERS (N_LAYERS),
    .N_LANES  (N_LANES),
    .ST_UPDATE(ST_UPDATE)
) u_dl_las_engine_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cf_g_valid(cf_g_valid),
    .cf_g_slot(cf_g_slot),
    .cf_g_col(cf_g_col),
    .cf_g_data(cf_g_data),
    .insert(insert),
    .wb_ctx(wb_ctx),
    .update_ctx(update_ctx),
    .buf_state_reg(buf_state_reg),
    .buf_slot_reg(buf_slot_reg),
    .buf_qm_reg(buf_qm_reg),
    .buf_search_reg(buf_search_reg),
    .wb_live(wb_live),
    .emit(emit),
    .hold(hold),
    .wb_z_reg(wb_z_reg),
    .wb_d_reg(wb_d_reg),
    .update_move_reg(update_move_reg),
    .update_index_reg(update_index_reg),
    .update_state_reg(update_state_reg),
    .pipe_valid_reg(pipe_valid_reg),
    .pipe_stall_reg(pipe_stall_reg),
    .ctx_parked_reg(ctx_parked_reg),
    .ctx_iters_reg(ctx_iters_reg),
    .ctx_allowance_reg(ctx_allowance_reg),
    .leave_valid(leave_valid),
    .leave_iters(leave_iters),
    .wb_converged(wb_converged),
    .wb_ctx_now(wb_ctx),
    .state_wr_data(state_wr_data),
    .state_wr_en(state_a_wr_en_reg),
    .state_a_data(state_a_data),
    .lane_in_ctx(lane_in_ctx)
);

// The pool is checked inside its edge registers: budgets and kills as they
// leave the registers, and the decision before its output register.
bind dl_las_pool dl_las_pool_checker #(
    .N_ENGINES(N_ENGINES),
    .N_JOBS(N_JOBS),
    .PARK_MAX(PARK_MAX),
    .SEQ_W(SEQ_W)
) u_dl_las_pool_checker (
    .clk(clk),
    .rst_n(rst_n),
    .budget_valid(budget_valid_reg),
    .budget_job(budget_job_reg),
    .budget_iters(budget_iters_reg),
    .kill_valid(kill_valid_reg),
    .kill_job(kill_job_reg),
    .query_job_next(query_job_next),
    .query_cap_next(query_cap_next),
    .query_allowance(query_allowance),
    .query_park(query_park),
    .query_hold(query_hold),
    .query_seq(query_seq),
    .take_valid(take_valid),
    .take_job(take_job),
    .take_allowance(take_allowance),
    .park_valid(park_valid),
    .park_job(park_job),
    .park_cap(park_cap),
    .park_limit(park_limit),
    .resolve_valid(resolve_valid_next),
    .resolve_final(resolve_final_next),
    .resolve_job(resolve_job_next),
    .resolve_seq(resolve_seq_next),
    .resolve_allowance(resolve_allowance_next),
    .credit_valid(credit_valid),
    .credit_job(credit_job),
    .credit_allowance(credit_allowance),
    .credit_iters(credit_iters),
    .leave_valid(leave_valid),
    .leave_job(leave_job),
    .leave_seq(leave_seq),
    .leave_iters(leave_iters),
    .early_leave(early_leave)
);
