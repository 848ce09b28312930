// dl_chan unit testbench: blocks from a vector file, every output against the model

`include "dl_defs.vh"

module tb_dl_chan;

  parameter int N_STREAMS = 32;
  parameter int N_LAYERS = 16;
  parameter int CHAN_MACS = 32;

  localparam int LAYER_W = $clog2(N_LAYERS);
  localparam int N_LANES = 2 * N_LAYERS;
  localparam int GZ_W = `DL_GZ_W;
  localparam int WIDE = 4096;
  localparam int MAX_BLOCKS = 256;
  localparam int MAX_ITEMS = 64;
  localparam int NKINDS = 9;
  localparam int K_LCF = 0, K_SCF = 1, K_SINR = 2, K_FLAG = 3, K_MFH = 4, K_DONE = 5, K_HDONE = 6;
  localparam int K_MFG = 7, K_MFA = 8;
  localparam int KILL_NONE = 0, KILL_EARLY = 1, KILL_COMMIT = 2;
  localparam logic [3:0] KILL_JOB = 4'd15;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT ports
  logic blk_valid;
  logic blk_ready;
  logic [3:0] blk_job;
  logic [2:0] blk_cell;
  logic [4:0] blk_layers;
  logic [5:0] blk_streams;
  logic [31:0] blk_qm;
  logic [15:0] blk_tp;
  logic blk_mode;
  logic [4:0] blk_cap;
  logic [31:0] blk_noise;
  logic [2:0] blk_hentry;
  logic [2:0] blk_ntiles;
  logic [8:0] blk_block;

  logic chan_h_rd;
  logic [2:0] chan_h_entry;
  logic [5:0] chan_h_beat;
  logic [511:0] chan_h_data;
  logic hdone_valid;
  logic [2:0] hdone_entry;

  logic slot_free_valid;
  logic [2:0] slot_free_slot;

  logic lcf_valid;
  logic [2:0] lcf_slot;
  logic [4:0] lcf_col;
  logic [N_LANES*GZ_W-1:0] lcf_gcol;
  logic [15:0] lcf_rcp_m;
  logic [5:0] lcf_rcp_e;

  logic scf_valid;
  logic [2:0] scf_slot;
  logic [3:0] scf_layer;
  logic [GZ_W-2:0] scf_gpp;
  logic [15:0] scf_inv_mu_m;
  logic [5:0] scf_inv_mu_e;
  logic [15:0] scf_llr_m;
  logic [6:0] scf_llr_e;
  logic [15:0] scf_inv_sigma2_m;
  logic [5:0] scf_inv_sigma2_e;

  logic sinr_valid;
  logic sinr_ready;
  logic [3:0] sinr_job;
  logic [8:0] sinr_block;
  logic [255:0] sinr_data;

  logic chan_singular_valid;
  logic [3:0] chan_singular_job;

  logic [3:0] mfb_free;
  logic mfh_wr_valid;
  logic [1:0] mfh_wr_bank;
  logic [LAYER_W-1:0] mfh_wr_row;
  logic mfh_wr_beat;
  logic [511:0] mfh_wr_data;
  logic mfg_wr_valid;
  logic [1:0] mfg_wr_bank;
  logic [LAYER_W-1:0] mfg_wr_row;
  logic [N_LAYERS*48+16-1:0] mfg_wr_data;
  logic mfa_wr_valid;
  logic [1:0] mfa_wr_bank;
  logic [LAYER_W-1:0] mfa_wr_row;
  logic [N_LAYERS*32+8-1:0] mfa_wr_data;
  logic mfb_done_valid;
  logic [1:0] mfb_done_bank;
  logic [3:0] mfb_done_job;
  logic [2:0] mfb_done_slot;
  logic [4:0] mfb_done_layers;
  logic [31:0] mfb_done_qm;
  logic [15:0] mfb_done_tp;
  logic mfb_done_mode;
  logic [4:0] mfb_done_cap;
  logic [2:0] mfb_done_ntiles;
  logic [8:0] mfb_done_block;
  logic mfb_done_killed;

  // Kills: one right after a block is accepted, and one in the cycle its bank
  // commit goes out. Both blocks have a job of their own.
  logic kill_valid;
  logic kill_early;
  logic kill_commit_armed;
  wire kill_at_commit = kill_commit_armed && mfb_done_valid && (mfb_done_job == KILL_JOB);
  assign kill_valid = kill_early || kill_at_commit;

  dl_chan #(
      .N_STREAMS(N_STREAMS),
      .N_LAYERS (N_LAYERS),
      .CHAN_MACS(CHAN_MACS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .blk_valid(blk_valid),
      .blk_ready(blk_ready),
      .blk_job(blk_job),
      .blk_cell(blk_cell),
      .blk_layers(blk_layers),
      .blk_streams(blk_streams),
      .blk_qm(blk_qm),
      .blk_tp(blk_tp),
      .blk_mode(blk_mode),
      .blk_cap(blk_cap),
      .blk_noise(blk_noise),
      .blk_hentry(blk_hentry),
      .blk_ntiles(blk_ntiles),
      .blk_block(blk_block),
      .chan_h_rd(chan_h_rd),
      .chan_h_entry(chan_h_entry),
      .chan_h_beat(chan_h_beat),
      .chan_h_data(chan_h_data),
      .hdone_valid(hdone_valid),
      .hdone_entry(hdone_entry),
      .slot_free_valid(slot_free_valid),
      .slot_free_slot(slot_free_slot),
      .kill_valid(kill_valid),
      .kill_job(KILL_JOB),
      .lcf_valid(lcf_valid),
      .lcf_slot(lcf_slot),
      .lcf_col(lcf_col),
      .lcf_gcol(lcf_gcol),
      .lcf_rcp_m(lcf_rcp_m),
      .lcf_rcp_e(lcf_rcp_e),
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
      .sinr_valid(sinr_valid),
      .sinr_ready(sinr_ready),
      .sinr_job(sinr_job),
      .sinr_block(sinr_block),
      .sinr_data(sinr_data),
      .chan_singular_valid(chan_singular_valid),
      .chan_singular_job(chan_singular_job),
      .mfb_free(mfb_free),
      .mfh_wr_valid(mfh_wr_valid),
      .mfh_wr_bank(mfh_wr_bank),
      .mfh_wr_row(mfh_wr_row),
      .mfh_wr_beat(mfh_wr_beat),
      .mfh_wr_data(mfh_wr_data),
      .mfg_wr_valid(mfg_wr_valid),
      .mfg_wr_bank(mfg_wr_bank),
      .mfg_wr_row(mfg_wr_row),
      .mfg_wr_data(mfg_wr_data),
      .mfa_wr_valid(mfa_wr_valid),
      .mfa_wr_bank(mfa_wr_bank),
      .mfa_wr_row(mfa_wr_row),
      .mfa_wr_data(mfa_wr_data),
      .mfb_done_valid(mfb_done_valid),
      .mfb_done_bank(mfb_done_bank),
      .mfb_done_job(mfb_done_job),
      .mfb_done_slot(mfb_done_slot),
      .mfb_done_layers(mfb_done_layers),
      .mfb_done_qm(mfb_done_qm),
      .mfb_done_tp(mfb_done_tp),
      .mfb_done_mode(mfb_done_mode),
      .mfb_done_cap(mfb_done_cap),
      .mfb_done_ntiles(mfb_done_ntiles),
      .mfb_done_block(mfb_done_block),
      .mfb_done_killed(mfb_done_killed)
  );

  // Vectors
  typedef struct {
    logic [3:0] job;
    logic [2:0] cell_id;
    logic [4:0] layers;
    logic [5:0] streams;
    logic [31:0] qm;
    logic [15:0] tp;
    logic mode;
    logic [4:0] cap;
    logic [31:0] noise;
    logic [2:0] ntiles;
    logic [8:0] block;
    int gap;
    int hold;
    int nbeats;
    int kill;
  } block_t;

  block_t blocks[MAX_BLOCKS];
  logic [511:0] hbeats[MAX_BLOCKS][32];
  logic [WIDE-1:0] expect_item[NKINDS][MAX_BLOCKS][MAX_ITEMS];
  int expect_count[NKINDS][MAX_BLOCKS];
  int nblocks;
  string kind_name[NKINDS] = '{"lcf", "scf", "sinr", "flag", "mfh", "done", "hdone", "mfg", "mfa"};

  task automatic load_vectors(string path);
    int fd;
    int code;
    string tag;
    int b;
    int kind;
    logic [WIDE-1:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FATAL cannot open %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end
    b = -1;
    nblocks = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) break;
      if (tag == "B") begin
        b = nblocks;
        nblocks++;
        code = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h %h %d %d %d %d",
            blocks[b].job,
            blocks[b].cell_id,
            blocks[b].layers,
            blocks[b].streams,
            blocks[b].qm,
            blocks[b].tp,
            blocks[b].mode,
            blocks[b].cap,
            blocks[b].noise,
            blocks[b].ntiles,
            blocks[b].block,
            blocks[b].gap,
            blocks[b].hold,
            blocks[b].nbeats,
            blocks[b].kill
        );
        for (int k = 0; k < NKINDS; k++) expect_count[k][b] = 0;
        for (int k = 0; k < 32; k++) hbeats[b][k] = '0;
      end else if (tag == "H") begin
        int beat;
        code = $fscanf(fd, "%d %h", beat, value);
        hbeats[b][beat] = value[511:0];
      end else begin
        code = $fscanf(fd, "%d %h", kind, value);
        expect_item[kind][b][expect_count[kind][b]] = value;
        expect_count[kind][b]++;
      end
    end
    $fclose(fd);
  endtask

  // Scoreboard
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int seen[NKINDS][MAX_BLOCKS];
  int block_of[NKINDS];
  logic [2:0] slot_of[MAX_BLOCKS];
  longint start_cycle[MAX_BLOCKS];
  longint end_cycle[MAX_BLOCKS];
  longint commit_cycle[MAX_BLOCKS];
  int accepted = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check_item(int kind, logic [WIDE-1:0] got, logic [2:0] slot,
                                     int has_slot);
    int b;
    b = block_of[kind];
    while (b < accepted && seen[kind][b] >= expect_count[kind][b]) b++;
    block_of[kind] = b;
    if (b >= accepted) begin
      failed++;
      $display("FAIL %s: output with no block outstanding at cycle %0d", kind_name[kind], cycle);
      return;
    end
    if (got !== expect_item[kind][b][seen[kind][b]] || (has_slot == 1 && slot !== slot_of[b]) ||
        (has_slot == 2 && slot[1:0] !== 2'(b % 4))) begin
      failed++;
      $display("FAIL %s block %0d item %0d cycle %0d", kind_name[kind], b, seen[kind][b], cycle);
      if (failed < 20) begin
        $display("  got    %0h slot %0d", got, slot);
        $display("  expect %0h slot %0d", expect_item[kind][b][seen[kind][b]], slot_of[b]);
      end
    end else begin
      passed++;
    end
    seen[kind][b]++;
    end_cycle[b] = cycle;
    if (kind == K_DONE) commit_cycle[b] = cycle;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (lcf_valid)
        check_item(K_LCF, WIDE'({lcf_col, lcf_gcol, lcf_rcp_e, lcf_rcp_m}), lcf_slot, 1);
      if (scf_valid)
        check_item(K_SCF, WIDE'({
                   scf_layer,
                   scf_gpp,
                   scf_inv_mu_e,
                   scf_inv_mu_m,
                   scf_llr_e,
                   scf_llr_m,
                   scf_inv_sigma2_e,
                   scf_inv_sigma2_m
                   }), scf_slot, 1);
      if (sinr_valid && sinr_ready)
        check_item(K_SINR, WIDE'({sinr_job, sinr_block, sinr_data}), 3'd0, 0);
      if (chan_singular_valid) check_item(K_FLAG, WIDE'(chan_singular_job), 3'd0, 0);
      if (mfh_wr_valid)
        check_item(K_MFH, WIDE'({mfh_wr_row, mfh_wr_beat, mfh_wr_data}), {1'b0, mfh_wr_bank}, 2);
      if (mfg_wr_valid) check_item(K_MFG, WIDE'({mfg_wr_row, mfg_wr_data}), {1'b0, mfg_wr_bank}, 2);
      if (mfa_wr_valid) check_item(K_MFA, WIDE'({mfa_wr_row, mfa_wr_data}), {1'b0, mfa_wr_bank}, 2);

      if (mfb_done_valid)
        check_item(K_DONE, WIDE'({
                   mfb_done_job,
                   mfb_done_layers,
                   mfb_done_qm,
                   mfb_done_tp,
                   mfb_done_mode,
                   mfb_done_cap,
                   mfb_done_ntiles,
                   mfb_done_block
                   }), mfb_done_slot, 1);
      if (mfb_done_valid && mfb_done_bank !== 2'(block_of[K_DONE] % 4)) begin
        failed++;
        $display("FAIL commit bank %0d at cycle %0d", mfb_done_bank, cycle);
      end
      if (hdone_valid) check_item(K_HDONE, WIDE'(hdone_entry), 3'd0, 0);
    end
  end

  function automatic bit block_complete(int b);
    for (int k = 0; k < NKINDS; k++) if (seen[k][b] < expect_count[k][b]) return 0;
    return 1;
  endfunction

  // H store, two-cycle read latency
  logic [511:0] hstore[8][32];
  int hentry_owner[8];
  logic [511:0] h_pipe[2];
  logic h_pipe_valid[2];

  always @(posedge clk) begin
    h_pipe[0] <= chan_h_rd ? hstore[chan_h_entry][chan_h_beat[4:0]] : {16{$urandom}};
    h_pipe[1] <= h_pipe[0];
    h_pipe_valid[0] <= chan_h_rd;
    h_pipe_valid[1] <= h_pipe_valid[0];
    if (rst_n && chan_h_rd && hentry_owner[chan_h_entry] < 0) begin
      failed++;
      $display("FAIL H store read of released entry %0d at cycle %0d", chan_h_entry, cycle);
    end
    if (rst_n && hdone_valid) hentry_owner[hdone_entry] = -1;
  end
  assign chan_h_data = h_pipe[1];

  // Slot and bank model
  logic [7:0] slot_busy;
  longint free_at[MAX_BLOCKS];
  bit freed[MAX_BLOCKS];
  longint bank_release_at[$];
  bit full_seen;
  int drive_index;
  int drive_gap;

  logic [3:0] bank_full;
  logic [1:0] bank_release_ptr;
  assign mfb_free = ~bank_full;

  function automatic logic [2:0] lowest_free();
    for (int s = 0; s < 8; s++) if (!slot_busy[s]) return 3'(s);
    return 3'd0;
  endfunction

  // Handshakes are taken on the values ahead of the edge, the same as the DUT
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_free_valid <= 1'b0;
      blk_valid <= 1'b0;
      kill_early <= 1'b0;
      kill_commit_armed <= 1'b0;
      bank_full <= 4'b0000;
      bank_release_ptr <= 2'd0;
    end else begin
      kill_early <= 1'b0;
      if (kill_at_commit) kill_commit_armed <= 1'b0;
      if (blk_valid && blk_ready) begin
        if (slot_busy == 8'hff) begin
          failed++;
          $display("FAIL block accepted with every slot busy at cycle %0d", cycle);
        end
        slot_of[accepted] = lowest_free();
        slot_busy[slot_of[accepted]] = 1'b1;
        start_cycle[accepted] = cycle;
        if (blocks[accepted].kill == KILL_EARLY) kill_early <= 1'b1;
        if (blocks[accepted].kill == KILL_COMMIT) kill_commit_armed <= 1'b1;
        accepted++;
        blk_valid <= 1'b0;
        blk_job <= 4'($urandom);
        blk_qm <= $urandom;
        blk_noise <= $urandom;
        drive_gap = (drive_index < nblocks) ? blocks[drive_index].gap : 0;
      end else if (!blk_valid && drive_index < nblocks) begin
        if (drive_gap > 0) begin
          drive_gap--;
        end else if (hentry_owner[drive_index%8] < 0) begin
          int b;
          b = drive_index;
          for (int k = 0; k < 32; k++) hstore[b%8][k] = hbeats[b][k];
          hentry_owner[b%8] = b;
          blk_valid <= 1'b1;
          blk_job <= blocks[b].job;
          blk_cell <= blocks[b].cell_id;
          blk_layers <= blocks[b].layers;
          blk_streams <= blocks[b].streams;
          blk_qm <= blocks[b].qm;
          blk_tp <= blocks[b].tp;
          blk_mode <= blocks[b].mode;
          blk_cap <= blocks[b].cap;
          blk_noise <= blocks[b].noise;
          blk_hentry <= 3'(b % 8);
          blk_ntiles <= blocks[b].ntiles;
          blk_block <= blocks[b].block;
          drive_index++;
        end
      end
      if (slot_free_valid) slot_busy[slot_free_slot] = 1'b0;

      // dl_chan releases the slot of a killed block itself
      for (int s = 0; s < 8; s++) begin
        if (dut.u_slots.kill_release[s]) begin
          int owner;
          owner = -1;
          for (int b = 0; b < accepted; b++)
          if (!freed[b] && blocks[b].kill != KILL_NONE && slot_of[b] == 3'(s)) owner = b;
          if (owner < 0) begin
            failed++;
            $display("FAIL release of slot %0d, which holds no killed block, at cycle %0d", s, cycle);
          end else begin
            passed++;
            freed[owner] = 1;
            slot_busy[s] = 1'b0;
          end
        end
      end
      if (slot_busy == 8'hff) full_seen = 1;

      slot_free_valid <= 1'b0;
      for (int b = 0; b < accepted; b++) begin
        if (!freed[b] && blocks[b].kill == KILL_NONE && block_complete(b)) begin
          if (free_at[b] < 0) free_at[b] = cycle + blocks[b].hold;
          if (cycle >= free_at[b]) begin
            freed[b] = 1;
            slot_free_valid <= 1'b1;
            slot_free_slot  <= slot_of[b];
            break;
          end
        end
      end

      if (mfb_done_valid) begin
        bank_full[mfb_done_bank] <= 1'b1;
        bank_release_at.push_back(cycle + 20 + longint'($urandom_range(0, 200)));
      end
      if (bank_release_at.size() > 0 && cycle >= bank_release_at[0]) begin
        void'(bank_release_at.pop_front());
        bank_full[bank_release_ptr] <= 1'b0;
        bank_release_ptr <= bank_release_ptr + 1'b1;
      end
    end
  end

  // The kill register leaves a commit in the kill cycle unmarked, dl_mf marks it
  always @(posedge clk) begin
    if (rst_n) begin
      if (mfb_done_valid && (mfb_done_killed !== (mfb_done_job == KILL_JOB && !kill_at_commit))) begin
        failed++;
        $display("FAIL mfb_done_killed %b for job %0d at cycle %0d", mfb_done_killed, mfb_done_job,
                 cycle);
      end

    end
  end

  function automatic bit kills_released();
    for (int b = 0; b < accepted; b++) if (blocks[b].kill != KILL_NONE && !freed[b]) return 0;
    return 1;
  endfunction

  bit debug;
  initial debug = $test$plusargs("debug");
  logic [3:0] last_state;
  always @(posedge clk) begin
    last_state <= {dut.l_busy_reg, dut.u_result.u_post.busy, dut.f_state_reg};
    if (debug && {dut.l_busy_reg, dut.u_result.u_post.busy, dut.f_state_reg} != last_state)
      $display(
          "%0d: factor %b result %b front %0d",
          cycle,
          dut.l_busy_reg,
          dut.u_result.u_post.busy,
          dut.f_state_reg
      );
  end

  always @(posedge clk) begin
    sinr_ready <= ($urandom_range(0, 3) != 0);
  end

  // Run control
  initial begin
    string path;
    int watchdog;
    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    load_vectors(path);
    for (int k = 0; k < NKINDS; k++) begin
      block_of[k] = 0;
      for (int b = 0; b < MAX_BLOCKS; b++) seen[k][b] = 0;
    end
    for (int b = 0; b < MAX_BLOCKS; b++) begin
      free_at[b] = -1;
      freed[b]   = 0;
    end
    for (int e = 0; e < 8; e++) hentry_owner[e] = -1;
    slot_busy   = 8'h00;
    drive_index = 0;
    drive_gap   = (nblocks > 0) ? blocks[0].gap : 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!(accepted == nblocks && nblocks > 0 && block_complete(
        nblocks - 1
    ) && kills_released())) begin
      @(posedge clk);
      if (cycle > watchdog) begin
        failed++;
        $display("FAIL watchdog at cycle %0d, %0d of %0d blocks accepted", cycle, accepted,
                 nblocks);
        break;
      end
    end
    repeat (20) @(posedge clk);
    report();
    $finish;
  end

  task automatic report();
    longint interval;
    longint interval_sum;
    longint interval_max;
    int interval_count;
    interval_sum   = 0;
    interval_max   = 0;
    interval_count = 0;
    for (int b = 0; b < accepted; b++) begin
      if (!block_complete(b)) begin
        failed++;
        $display("FAIL block %0d incomplete", b);
      end
      if (blocks[b].kill != KILL_NONE && !freed[b]) begin
        failed++;
        $display("FAIL killed block %0d kept its slot", b);
      end
    end

    // Commit to commit of full-size blocks sent back to back, once the pipe is full
    for (int b = 2; b < accepted; b++) begin
      if (blocks[b].gap == 0 && blocks[b-1].gap == 0 && blocks[b].hold < 100 && blocks[b-1].hold < 100 &&
          blocks[b].layers == N_LAYERS && blocks[b-1].layers == N_LAYERS &&
          blocks[b].streams == N_STREAMS && blocks[b-1].streams == N_STREAMS &&
          blocks[b-2].layers == N_LAYERS && blocks[b-2].streams == N_STREAMS) begin
        interval = commit_cycle[b] - commit_cycle[b-1];
        interval_sum += interval;
        interval_count++;
        if (interval > interval_max) interval_max = interval;
      end
    end
    if (accepted > 0)
      $display(
          "cycles per %0dx%0d block: %0d from start to last coefficient on an idle unit",
          N_STREAMS,
          N_LAYERS,
          end_cycle[0] - start_cycle[0]
      );
    if (interval_count > 0)
      $display(
          "cycles per %0dx%0d block back to back: mean %0d, max %0d over %0d intervals",
          N_STREAMS,
          N_LAYERS,
          interval_sum / interval_count,
          interval_max,
          interval_count
      );
    if (!full_seen) $display("note: slot exhaustion was not reached");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1);
  endtask

endmodule
