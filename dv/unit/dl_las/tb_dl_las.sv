// dl_las unit testbench, with dl_soft behind it
`include "dl_defs.vh"

// Waivers for this testbench only. The monitors count and look up expected
// results with blocking assignments in clocked processes, two of them add to
// the same pass counter, and counters start from their declared values.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */

module tb_dl_las;

  parameter int N_LAYERS = 16;
  parameter int N_ENGINES = 4;
  parameter int TIMEOUT = 400000;

  localparam int N_LANES = 2 * N_LAYERS;
  localparam int Z_BUS = N_LANES * `DL_Z_W;
  localparam int D_BUS = N_LANES * `DL_D_W;
  localparam int X_BUS = N_LANES * `DL_X_W;
  localparam int G_BUS = N_LANES * `DL_GZ_W;
  localparam int LLR_BUS = N_LAYERS * 64;
  localparam int MAX_RE = 16384;

  string VECTORS = "vectors";
  int READY_PERCENT = 70;
  initial begin
    if (!$value$plusargs("VECTORS=%s", VECTORS)) VECTORS = "vectors";
    if (!$value$plusargs("READY=%d", READY_PERCENT)) READY_PERCENT = 70;
  end

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Coefficient broadcast
  logic lcf_valid = 1'b0;
  logic [`DL_SLOT_W-1:0] lcf_slot;
  logic [`DL_COORD_W-1:0] lcf_col;
  logic [G_BUS-1:0] lcf_gcol;
  logic [`DL_RCP_W-1:0] lcf_rcp_m;
  logic [`DL_RCP_E_W-1:0] lcf_rcp_e;

  // RE in
  logic mre_valid = 1'b0;
  logic mre_ready;
  logic [`DL_JOB_W-1:0] mre_job;
  logic [`DL_SLOT_W-1:0] mre_slot;
  logic [`DL_TAG_W-1:0] mre_tag;
  logic [`DL_RE_W-1:0] mre_re;
  logic mre_mode;
  logic [`DL_LAYER_MASK_W-1:0] mre_tp;
  logic [`DL_QM_VEC_W-1:0] mre_qm;
  logic [`DL_LAYERS_W-1:0] mre_layers;
  logic [`DL_CAP_W-1:0] mre_cap;
  logic mre_last_of_block;
  logic mre_last_of_tile;
  logic [Z_BUS-1:0] mre_z;
  logic [D_BUS-1:0] mre_d;
  logic [X_BUS-1:0] mre_x;

  // dl_las to dl_soft
  logic lre_valid;
  logic lre_ready;
  logic [`DL_JOB_W-1:0] lre_job;
  logic [`DL_SLOT_W-1:0] lre_slot;
  logic [`DL_TAG_W-1:0] lre_tag;
  logic [`DL_RE_W-1:0] lre_re;
  logic lre_mode;
  logic [`DL_LAYER_MASK_W-1:0] lre_tp;
  logic [`DL_QM_VEC_W-1:0] lre_qm;
  logic [`DL_LAYERS_W-1:0] lre_layers;
  logic [`DL_CAP_W-1:0] lre_cap;
  logic lre_last_of_block;
  logic lre_last_of_tile;
  logic [Z_BUS-1:0] lre_z;
  logic [D_BUS-1:0] lre_d;
  logic [X_BUS-1:0] lre_x;
  logic lre_searched;
  logic lre_degraded;
  logic [`DL_ITERS_W-1:0] lre_iters;

  // Soft output coefficients
  logic scf_valid = 1'b0;
  logic [`DL_SLOT_W-1:0] scf_slot;
  logic [3:0] scf_layer;
  logic [`DL_GZ_W-2:0] scf_gpp;
  logic [`DL_RCP_W-1:0] scf_inv_mu_m;
  logic [`DL_RCP_E_W-1:0] scf_inv_mu_e;
  logic [`DL_RCP_W-1:0] scf_llr_m;
  logic [`DL_SCALE_E_W-1:0] scf_llr_e;
  logic [`DL_RCP_W-1:0] scf_inv_sigma2_m;
  logic [`DL_RCP_E_W-1:0] scf_inv_sigma2_e;

  // LLRs out
  logic llr_valid;
  logic llr_ready;
  logic [`DL_JOB_W-1:0] llr_job;
  logic [`DL_TAG_W-1:0] llr_tag;
  logic [`DL_RE_W-1:0] llr_re;
  logic [LLR_BUS-1:0] llr_data;
  logic slot_free_valid;
  logic [`DL_SLOT_W-1:0] slot_free_slot;
  logic racc_valid;
  logic [`DL_JOB_W-1:0] racc_job;
  logic [4:0] racc_iters;
  logic racc_degraded;

  logic budget_valid = 1'b0;
  logic [`DL_JOB_W-1:0] budget_job = '0;
  logic [`DL_BUDGET_W-1:0] budget_iters = '0;

  logic kill_valid = 1'b0;
  logic [`DL_JOB_W-1:0] kill_job = '0;

  dl_las #(
      .N_LAYERS (N_LAYERS),
      .N_ENGINES(N_ENGINES)
  ) u_las (
      .clk(clk),
      .rst_n(rst_n),
      .lcf_valid(lcf_valid),
      .lcf_slot(lcf_slot),
      .lcf_col(lcf_col),
      .lcf_gcol(lcf_gcol),
      .lcf_rcp_m(lcf_rcp_m),
      .lcf_rcp_e(lcf_rcp_e),
      .mre_valid(mre_valid),
      .mre_ready(mre_ready),
      .mre_job(mre_job),
      .mre_slot(mre_slot),
      .mre_tag(mre_tag),
      .mre_re(mre_re),
      .mre_mode(mre_mode),
      .mre_tp(mre_tp),
      .mre_qm(mre_qm),
      .mre_layers(mre_layers),
      .mre_cap(mre_cap),
      .mre_last_of_block(mre_last_of_block),
      .mre_last_of_tile(mre_last_of_tile),
      .mre_z(mre_z),
      .mre_d(mre_d),
      .mre_x(mre_x),
      .lre_valid(lre_valid),
      .lre_ready(lre_ready),
      .lre_job(lre_job),
      .lre_slot(lre_slot),
      .lre_tag(lre_tag),
      .lre_re(lre_re),
      .lre_mode(lre_mode),
      .lre_tp(lre_tp),
      .lre_qm(lre_qm),
      .lre_layers(lre_layers),
      .lre_cap(lre_cap),
      .lre_last_of_block(lre_last_of_block),
      .lre_last_of_tile(lre_last_of_tile),
      .lre_z(lre_z),
      .lre_d(lre_d),
      .lre_x(lre_x),
      .lre_searched(lre_searched),
      .lre_degraded(lre_degraded),
      .lre_iters(lre_iters),
      .budget_valid(budget_valid),
      .budget_job(budget_job),
      .budget_iters(budget_iters),
      .kill_valid(kill_valid),
      .kill_job(kill_job)
  );

  dl_soft #(
      .N_LAYERS(N_LAYERS)
  ) u_soft (
      .clk(clk),
      .rst_n(rst_n),
      .scf_valid(scf_valid),
      .scf_slot(scf_slot),
      .scf_layer(scf_layer),
      .scf_gpp(scf_gpp),
      .scf_inv_mu_m(scf_inv_mu_m),
      .scf_inv_mu_e(scf_inv_mu_e),
      .scf_llr_m(scf_llr_m),
      .scf_llr_e(scf_llr_e),
      .scf_inv_sigma2_m(scf_inv_sigma2_m),
      .scf_inv_sigma2_e(scf_inv_sigma2_e),
      .lre_valid(lre_valid),
      .lre_ready(lre_ready),
      .lre_job(lre_job),
      .lre_slot(lre_slot),
      .lre_tag(lre_tag),
      .lre_re(lre_re),
      .lre_mode(lre_mode),
      .lre_tp(lre_tp),
      .lre_qm(lre_qm),
      .lre_layers(lre_layers),
      .lre_cap(lre_cap),
      .lre_last_of_block(lre_last_of_block),
      .lre_last_of_tile(lre_last_of_tile),
      .lre_z(lre_z),
      .lre_d(lre_d),
      .lre_x(lre_x),
      .lre_searched(lre_searched),
      .lre_degraded(lre_degraded),
      .lre_iters(lre_iters),
      .llr_valid(llr_valid),
      .llr_ready(llr_ready),
      .llr_job(llr_job),
      .llr_tag(llr_tag),
      .llr_re(llr_re),
      .llr_data(llr_data),
      .slot_free_valid(slot_free_valid),
      .slot_free_slot(slot_free_slot),
      .racc_valid(racc_valid),
      .racc_job(racc_job),
      .racc_iters(racc_iters),
      .racc_degraded(racc_degraded),
      .kill_valid(kill_valid),
      .kill_job(kill_job)
  );

  // Expected results by RE number
  logic [Z_BUS-1:0] expect_z[MAX_RE];
  logic [D_BUS-1:0] expect_d[MAX_RE];
  logic [LLR_BUS-1:0] expect_llr[MAX_RE];
  logic [4:0] expect_iters[MAX_RE];
  logic expect_searched[MAX_RE];
  logic expect_degraded[MAX_RE];
  logic [`DL_SLOT_W-1:0] expect_slot[MAX_RE];
  logic [`DL_JOB_W-1:0] expect_job[MAX_RE];
  logic expect_killable[MAX_RE];
  int n_required = 0;
  int n_sent = 0;
  bit started = 1'b0;
  int kill_cycle[16];
  bit killed[16];
  bit kill_armed[16];
  bit kill_hit_wait[16];
  bit budget_phase = 1'b1;
  int gap_percent = 20;
  int seen_las[MAX_RE];
  int seen_llr[MAX_RE];
  int n_expected = 0;

  int passed = 0;
  int resets = 0;
  int failed = 0;
  int cycle = 0;
  bit driver_done = 1'b0;

  task automatic fail(input string what);
    failed++;
    if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
  endtask

  // Slot bookkeeping: REs of a slot sent and not yet out of dl_las
  int slot_inside[8];
  logic [3:0] slot_job[8];
  bit slot_last_sent[8];
  bit slot_released[8];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic kill_now(input logic [3:0] job);
    if (mre_job == job) mre_valid <= 1'b0;
    kill_valid <= 1'b1;
    kill_job <= job;
    kill_cycle[job] = cycle + 1;
    killed[job] = 1'b1;
    @(posedge clk);
    kill_valid <= 1'b0;
    for (int s = 0; s < 8; s++) begin
      if (slot_job[s] == job) begin
        slot_inside[s]   = 0;
        slot_released[s] = 1'b1;
      end
    end
  endtask

  // An armed job is killed as soon as one of its REs is parked for the
  // budget pool
  function automatic int armed_waiting();
    for (int j = 0; j < 16; j++) begin
      if (kill_armed[j] && !killed[j] && u_las.u_pool.parked_reg[j] != 0) return j;
    end
    return -1;
  endfunction

  // Output stall: dl_soft is held off while the REs of the filler job fill it,
  // and the filler stops once the dl_las output register is blocked
  bit stall_output = 1'b0;
  int stall_job = -1;
  int all_parked_seen = 0;

  function automatic bit output_blocked();
    return u_las.out_valid_reg && !lre_ready;
  endfunction

  logic [N_ENGINES-1:0] engine_all_parked;

  for (genvar e = 0; e < N_ENGINES; e++) begin : g_parked
    assign engine_all_parked[e] = &(u_las.g_engine[e].u_engine.ctx_valid_reg &
                                    u_las.g_engine[e].u_engine.ctx_parked_reg);
  end

  // A parked RE that reached a search limit above 0 without converging
  logic [N_ENGINES-1:0] engine_limit_stall;

  for (genvar e = 0; e < N_ENGINES; e++) begin : g_stall
    logic [15:0] stalled;
    for (genvar c = 0; c < 16; c++) begin : g_ctx
      assign stalled[c] = u_las.g_engine[e].u_engine.ctx_valid_reg[c] &&
          u_las.g_engine[e].u_engine.ctx_stall_reg[c] &&
          u_las.g_engine[e].u_engine.ctx_allowance_reg[c] != 0;
    end
    assign engine_limit_stall[e] = |stalled;
  end

  function automatic bit every_context_parked();
    return &engine_all_parked;
  endfunction

  initial begin
    int fd;
    int code;
    string kind;
    logic [13:0] id;
    logic [4:0] iters;
    logic killable;
    logic searched;
    logic degraded;
    logic [2:0] slot;
    logic [Z_BUS-1:0] z;
    logic [D_BUS-1:0] d;
    logic [LLR_BUS-1:0] llr;

    #0;
    fd = $fopen({VECTORS, "/expect.txt"}, "r");
    if (fd == 0) begin
      $display("cannot open %s/expect.txt", VECTORS);
      $display("0 passed, 1 failed");
      $finish;
    end
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1 || kind == "END") break;
      code = $fscanf(fd, "%h %h %h %h %h %h %h %h %h", id, killable, iters, searched, degraded,
                     slot, z, d, llr);
      expect_killable[id] = killable;
      if (!killable) n_required++;
      expect_z[id] = z;
      expect_d[id] = d;
      expect_llr[id] = llr;
      expect_iters[id] = iters;
      expect_searched[id] = searched;
      expect_degraded[id] = degraded;
      expect_slot[id] = slot;
      n_expected++;
    end
    $fclose(fd);
  end

  // Driver
  initial begin
    int fd;
    int code;
    string kind;
    logic [13:0] id;
    logic [2:0] slot;
    logic [4:0] col;
    logic [G_BUS-1:0] gcol;
    logic [15:0] rcp_m;
    logic [5:0] rcp_e;
    logic [3:0] job;
    logic mode;
    logic [15:0] tp;
    logic [31:0] qm;
    logic [4:0] layers;
    logic [4:0] cap;
    logic last;
    logic [Z_BUS-1:0] z;
    logic [D_BUS-1:0] d;
    logic [X_BUS-1:0] x;
    logic [3:0] layer;
    logic [22:0] gpp;
    logic [15:0] mu_m;
    logic [5:0] mu_e;
    logic [15:0] llr_m;
    logic [6:0] llr_e;
    logic [15:0] sigma_m;
    logic [5:0] sigma_e;

    for (int s = 0; s < 8; s++) begin
      slot_inside[s] = 0;
      slot_last_sent[s] = 1'b0;
      slot_released[s] = 1'b1;
    end
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    started = 1'b1;
    repeat (3) @(posedge clk);

    fd = $fopen({VECTORS, "/stim.txt"}, "r");
    if (fd == 0) begin
      $display("cannot open %s/stim.txt", VECTORS);
      $display("0 passed, 1 failed");
      $finish;
    end
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1 || kind == "END") break;
      if (kind == "W") begin
        code = $fscanf(fd, "%h", slot);
        lcf_valid <= 1'b0;
        scf_valid <= 1'b0;
        mre_valid <= 1'b0;
        while (!slot_released[slot]) @(posedge clk);
      end else if (kind == "K") begin
        code = $fscanf(fd, "%h", job);
        lcf_valid <= 1'b0;
        scf_valid <= 1'b0;
        mre_valid <= 1'b0;
        kill_now(job);
      end else if (kind == "A") begin
        code = $fscanf(fd, "%h", job);
        kill_armed[job] = 1'b1;
      end else if (kind == "B") begin
        logic [`DL_BUDGET_W-1:0] budget;
        code = $fscanf(fd, "%h %h", job, budget);
        lcf_valid <= 1'b0;
        scf_valid <= 1'b0;
        mre_valid <= 1'b0;
        budget_valid <= 1'b1;
        budget_job <= job;
        budget_iters <= budget;
        @(posedge clk);
        budget_valid <= 1'b0;
        @(posedge clk);
      end else if (kind == "D") begin
        bit busy;
        lcf_valid <= 1'b0;
        scf_valid <= 1'b0;
        mre_valid <= 1'b0;
        budget_phase = 1'b0;
        do begin
          @(posedge clk);
          busy = 1'b0;
          for (int i = 0; i < n_sent; i++) begin
            if (!expect_killable[i] && seen_llr[i] == 0) busy = 1'b1;
          end
        end while (busy);
      end else if (kind == "X") begin
        int length;
        code = $fscanf(fd, "%d", length);
        lcf_valid <= 1'b0;
        scf_valid <= 1'b0;
        mre_valid <= 1'b0;
        rst_n <= 1'b0;
        repeat (length) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        // What was in flight is gone
        for (int i = 0; i < n_sent; i++) begin
          if (seen_llr[i] == 0 && !expect_killable[i]) begin
            expect_killable[i] = 1'b1;
            n_required--;
          end
        end
        for (int s = 0; s < 8; s++) begin
          slot_inside[s]   = 0;
          slot_released[s] = 1'b1;
        end
        resets++;
      end else if (kind == "G") begin
        code = $fscanf(fd, "%d", gap_percent);
      end else if (kind == "Q") begin
        code = $fscanf(fd, "%h", job);
        stall_output = 1'b1;
        stall_job = int'(job);
      end else if (kind == "Y") begin
        int limit;
        code = $fscanf(fd, "%d", limit);
        mre_valid <= 1'b0;
        while (!every_context_parked() && limit > 0) begin
          @(posedge clk);
          limit--;
        end
        if (every_context_parked()) all_parked_seen++;
        else fail("not every context held a parked RE");
        stall_output = 1'b0;
        stall_job = -1;
      end else if (kind == "S") begin
        code = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h",
            slot,
            layer,
            gpp,
            mu_m,
            mu_e,
            llr_m,
            llr_e,
            sigma_m,
            sigma_e
        );
        mre_valid <= 1'b0;
        lcf_valid <= 1'b0;
        scf_valid <= 1'b1;
        scf_slot <= slot;
        scf_layer <= layer;
        scf_gpp <= gpp;
        scf_inv_mu_m <= mu_m;
        scf_inv_mu_e <= mu_e;
        scf_llr_m <= llr_m;
        scf_llr_e <= llr_e;
        scf_inv_sigma2_m <= sigma_m;
        scf_inv_sigma2_e <= sigma_e;
        @(posedge clk);
      end else if (kind == "C") begin
        code = $fscanf(fd, "%h %h %h %h %h", slot, col, gcol, rcp_m, rcp_e);
        slot_released[slot] = 1'b0;
        slot_last_sent[slot] = 1'b0;
        slot_job[slot] = 'x;
        mre_valid <= 1'b0;
        scf_valid <= 1'b0;
        lcf_valid <= 1'b1;
        lcf_slot  <= slot;
        lcf_col   <= col;
        lcf_gcol  <= gcol;
        lcf_rcp_m <= rcp_m;
        lcf_rcp_e <= rcp_e;
        @(posedge clk);
      end else begin
        code = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h %h %h",
            id,
            job,
            slot,
            mode,
            tp,
            qm,
            layers,
            cap,
            last,
            z,
            d,
            x
        );
        expect_job[id] = job;
        n_sent = int'(id) + 1;
        if (armed_waiting() >= 0) begin
          mre_valid <= 1'b0;
          kill_now(4'(armed_waiting()));
        end
        if (stall_output && int'(job) == stall_job) begin
          if (output_blocked()) begin
            mre_valid <= 1'b0;
            continue;
          end
          mre_valid <= 1'b0;
          repeat (3) @(posedge clk);
        end
        // dl_mf offers no RE of a job after its kill
        if (killed[job]) begin
          mre_valid <= 1'b0;
          continue;
        end
        lcf_valid <= 1'b0;
        scf_valid <= 1'b0;
        slot_job[slot] = job;
        if (($urandom % 100) < gap_percent) begin
          mre_valid <= 1'b0;
          while (($urandom % 100) < 50) @(posedge clk);
          @(posedge clk);
        end
        mre_valid <= 1'b1;
        mre_job <= job;
        mre_slot <= slot;
        mre_tag <= id[13:8];
        mre_re <= id[7:0];
        mre_mode <= mode;
        mre_tp <= tp;
        mre_qm <= qm;
        mre_layers <= layers;
        mre_cap <= cap;
        mre_last_of_block <= last;
        mre_last_of_tile <= last;
        mre_z <= z;
        mre_d <= d;
        mre_x <= x;
        @(posedge clk);
        while (!mre_ready && !killed[job]) begin
          if (armed_waiting() >= 0) kill_now(4'(armed_waiting()));
          else @(posedge clk);
        end
        if (!mre_ready) continue;
        slot_inside[slot]++;
        if (last) slot_last_sent[slot] = 1'b1;
      end
    end
    lcf_valid <= 1'b0;
    scf_valid <= 1'b0;
    mre_valid <= 1'b0;
    $fclose(fd);
    driver_done = 1'b1;
  end

  // Output backpressure
  always @(posedge clk) begin
    llr_ready <= !stall_output && (($urandom % 100) < READY_PERCENT);
  end

  // dl_las monitor
  int las_count = 0;
  longint iter_total = 0;

  always @(posedge clk) begin
    if (rst_n && lre_valid && lre_ready) begin
      logic [13:0] id;
      id = {lre_tag, lre_re};
      if (!expect_killable[id]) las_count++;
      if (kill_cycle[lre_job] != 0 && cycle > kill_cycle[lre_job]) begin
        fail($sformatf("RE %0d of job %0d left dl_las after its kill", id, lre_job));
      end
      iter_total += longint'(lre_iters);
      if (seen_las[id] != 0) fail($sformatf("RE %0d left dl_las twice", id));
      seen_las[id]++;
      if (lre_z !== expect_z[id]) fail($sformatf("RE %0d z mismatch", id));
      else passed++;
      if (lre_d !== expect_d[id]) fail($sformatf("RE %0d d mismatch", id));
      else passed++;
      if (lre_iters !== expect_iters[id] || lre_searched !== expect_searched[id] ||
          lre_degraded !== expect_degraded[id]) begin
        fail($sformatf(
             "RE %0d iters %0d/%0d searched %0d/%0d degraded %0d/%0d",
             id,
             lre_iters,
             expect_iters[id],
             lre_searched,
             expect_searched[id],
             lre_degraded,
             expect_degraded[id]
             ));
      end else passed++;
      if (lre_slot !== expect_slot[id] || lre_job !== expect_job[id]) begin
        fail($sformatf("RE %0d tags", id));
      end
      slot_inside[lre_slot]--;
      if (lre_last_of_block) begin
        if (slot_inside[lre_slot] != 0 || !slot_last_sent[lre_slot]) begin
          fail(
              $sformatf(
              "RE %0d flagged last of slot %0d with %0d inside", id, lre_slot, slot_inside[lre_slot]
              ));
        end else passed++;
      end
    end
  end

  // dl_soft monitor
  int llr_count = 0;
  int racc_count = 0;
  longint racc_iters_total = 0;
  longint expect_iters_total = 0;
  int racc_degraded_total = 0;
  int expect_degraded_total = 0;
  int racc_per_job[16];
  int llr_per_job[16];

  always @(posedge clk) begin
    if (rst_n && llr_valid && llr_ready) begin
      logic [13:0] id;
      id = {llr_tag, llr_re};
      if (!expect_killable[id]) llr_count++;
      if (kill_cycle[llr_job] != 0 && cycle > kill_cycle[llr_job]) begin
        fail($sformatf("RE %0d of job %0d left dl_soft after its kill", id, llr_job));
      end
      if (seen_llr[id] != 0) fail($sformatf("RE %0d left dl_soft twice", id));
      seen_llr[id]++;
      if (seen_las[id] == 0) fail($sformatf("RE %0d left dl_soft before dl_las", id));
      expect_iters_total += longint'(expect_iters[id]);
      expect_degraded_total += int'(expect_degraded[id]);
      llr_per_job[llr_job]++;
      if (llr_data !== expect_llr[id] || llr_job !== expect_job[id]) begin
        fail($sformatf("RE %0d LLRs %h expected %h", id, llr_data, expect_llr[id]));
      end else passed++;
    end
    if (started && racc_valid) begin
      racc_count++;
      racc_iters_total += longint'(racc_iters);
      racc_degraded_total += int'(racc_degraded);
      racc_per_job[racc_job]++;
    end
    if (started && slot_free_valid) begin
      if (slot_released[slot_free_slot] || slot_inside[slot_free_slot] != 0) begin
        fail($sformatf("slot %0d released early", slot_free_slot));
      end
      slot_released[slot_free_slot] = 1'b1;
    end
  end

  // Soft output rate while REs are offered without gaps
  int soft_offered = 0;
  int soft_taken = 0;

  always @(posedge clk) begin
    if (rst_n && gap_percent == 0 && !stall_output && lre_valid) begin
      soft_offered++;
      if (lre_ready) soft_taken++;
    end
  end

  // Budget pool: parked REs, longest hold at the input, engines used by the
  // budget jobs, and a kill landing on a job with parked REs
  int early_count = 0;
  int stall_count = 0;
  logic [N_ENGINES-1:0] stall_seen = '0;
  int wait_run = 0;
  int wait_longest = 0;
  int wait_count = 0;
  int park_count = 0;
  int other_taken = 0;
  logic [N_ENGINES-1:0] budget_engines = '0;
  int budget_last_id = -1;
  bit budget_out_of_order = 1'b0;

  always @(posedge clk) begin
    if (rst_n && u_las.park_valid) park_count++;
    if (rst_n) early_count += $countones(u_las.early_leave);
    for (int e = 0; e < N_ENGINES; e++) begin
      if (rst_n && engine_limit_stall[e] && !stall_seen[e]) stall_count++;
      stall_seen[e] = rst_n && engine_limit_stall[e];
    end
    if (rst_n && u_las.engine_take_valid && u_las.u_pool.parked_reg[u_las.engine_take_job] == 0) begin
      bit any_parked;
      any_parked = 1'b0;
      for (int j = 0; j < 16; j++) if (u_las.u_pool.parked_reg[j] != 0) any_parked = 1'b1;
      if (any_parked) other_taken++;
    end
    if (rst_n && u_las.hold_valid) begin
      if (wait_run == 0) wait_count++;
      wait_run++;
      if (wait_run > wait_longest) wait_longest = wait_run;
    end else begin
      wait_run = 0;
    end
    if (rst_n && budget_phase && u_las.in_job_reg == 4'd12) budget_engines |= u_las.engine_push;
    if (rst_n && budget_phase && lre_valid && lre_ready && lre_job == 4'd12) begin
      if (int'({lre_tag, lre_re}) < budget_last_id) budget_out_of_order = 1'b1;
      else budget_last_id = int'({lre_tag, lre_re});
    end
    if (rst_n && u_las.kill_valid_reg && u_las.u_pool.parked_reg[u_las.kill_job_reg] != 0) begin
      kill_hit_wait[u_las.kill_job_reg] = 1'b1;
    end
  end

  // A kill empties the job's pool
  logic pool_check_reg = 1'b0;
  logic [3:0] pool_check_job_reg;

  always @(posedge clk) begin
    pool_check_reg <= rst_n && u_las.kill_valid_reg;
    pool_check_job_reg <= u_las.kill_job_reg;
    if (pool_check_reg && (u_las.u_pool.slack_now[pool_check_job_reg] != 0 ||
                           u_las.u_pool.inside_reg[pool_check_job_reg] != 0 ||
                           u_las.u_pool.parked_reg[pool_check_job_reg] != 0 ||
                           u_las.u_pool.limit_reg[pool_check_job_reg] != 0)) begin
      fail($sformatf("pool of killed job %0d not released", pool_check_job_reg));
    end
  end

  // Engine occupancy: iterations per cycle while all 16 contexts are searching
  longint full_cycles = 0;
  longint full_iterations = 0;

  always @(posedge clk) begin
    if (rst_n && (&u_las.g_engine[0].u_engine.ctx_valid_reg) &&
        !(|u_las.g_engine[0].u_engine.ctx_parked_reg)) begin
      full_cycles++;
      if (u_las.g_engine[0].u_engine.read_valid &&
          !u_las.g_engine[0].u_engine.ctx_done_reg[u_las.g_engine[0].u_engine.rr_reg]) begin
        full_iterations++;
      end
    end
  end

  // End of test
  initial begin
    int limit;
    limit = TIMEOUT;
    void'($value$plusargs("WATCHDOG=%d", limit));
    wait (rst_n);
    while (!(driver_done && llr_count == n_required) && cycle < limit) @(posedge clk);
    repeat (200) @(posedge clk);
    if (cycle >= limit) begin
      fail(
          $sformatf(
          "watchdog: %0d of %0d REs left dl_las, %0d left dl_soft", las_count, n_expected, llr_count
          ));
    end
    for (int i = 0; i < n_expected; i++) begin
      if (expect_killable[i] ? (seen_llr[i] > 1 || seen_llr[i] > seen_las[i])
          : (seen_las[i] != 1 || seen_llr[i] != 1)) begin
        fail($sformatf("RE %0d left dl_las %0d and dl_soft %0d times", i, seen_las[i], seen_llr[i]
             ));
        break;
      end
    end
    begin
      int dropped;
      int reported;
      dropped  = 0;
      reported = n_required;
      for (int i = 0; i < n_expected; i++) begin
        if (expect_killable[i] && seen_llr[i] == 0) dropped++;
        if (expect_killable[i] && seen_llr[i] == 1) reported++;
      end
      if (racc_count != reported)
        fail($sformatf("%0d RE reports for %0d REs", racc_count, reported));
      $display("killed job and resets: %0d REs dropped, %0d resets", dropped, resets);
    end
    for (int j = 0; j < 16; j++) begin
      if (kill_armed[j] && !kill_hit_wait[j]) begin
        fail($sformatf("the kill of job %0d did not land on a waiting RE", j));
      end
    end
    if (budget_engines != {N_ENGINES{1'b1}}) begin
      fail($sformatf("budget job 12 used engines %b only", budget_engines));
    end
    if (!budget_out_of_order) fail("budget job 12 left dl_las in RE order");
    if (park_count == 0) fail("no RE was parked");
    if (early_count == 0) fail("no parked RE converged within its search limit");
    if (stall_count == 0) fail("no parked RE reached a search limit above 0 undecided");
    if (other_taken == 0) fail("no RE of another job entered an engine while a job had parked REs");
    $display("budget pool: %0d REs parked, %0d REs of other jobs taken during a wait, %0d holds at the input, longest %0d cycles",
             park_count, other_taken, wait_count, wait_longest);
    $display("every context parked: reached %0d times", all_parked_seen);
    $display("parked REs: %0d left converged within their search limit, %0d stalls at a limit above 0",
             early_count, stall_count);
    $display("REs %0d, iterations %0d, cycles %0d", las_count, iter_total, cycle);
    $display("dl_soft took %0d REs in %0d cycles of REs offered back to back (%0.2f cycles per RE)",
             soft_taken, soft_offered, real'(soft_offered) / real'(soft_taken));
    if (full_cycles > 0) begin
      $display("engine 0 with 16 REs present: %0d cycles, %0.3f iterations per cycle", full_cycles,
               real'(full_iterations) / real'(full_cycles));
    end else begin
      $display("engine 0 never held 16 REs");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dl_las unit test failed");
    $finish;
  end

endmodule
