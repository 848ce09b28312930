// Bound assertions of dl_chan: handshakes, block slots and the order of outputs

module dl_chan_checker #(
    parameter int N_LAYERS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic blk_valid,
    input logic blk_ready,
    input logic [3:0] blk_job,
    input logic [4:0] blk_layers,
    input logic [5:0] blk_streams,
    input logic [31:0] blk_qm,
    input logic [31:0] blk_noise,
    input logic [2:0] blk_hentry,
    input logic sinr_valid,
    input logic sinr_ready,
    input logic [255:0] sinr_data,
    input logic [8:0] sinr_block,
    input logic [3:0] sinr_job,
    input logic slot_free_valid,
    input logic [2:0] slot_free_slot,
    input logic [7:0] slot_busy_reg,
    input logic [2:0] free_slot,
    input logic lcf_valid,
    input logic [2:0] lcf_slot,
    input logic scf_valid,
    input logic [2:0] scf_slot,
    input logic mfb_done_valid,
    input logic [2:0] mfb_done_slot,
    input logic [1:0] mfb_done_bank,
    input logic [3:0] mfb_free,
    input logic [1:0] bank_next_reg,
    input logic [7:0] slot_killed_reg,
    input logic [7:0] kill_release,
    input logic [3:0] mfb_done_job,
    input logic mfb_done_killed,
    input logic chan_singular_valid,
    input logic [3:0] chan_singular_job,
    input logic kill_valid,
    input logic [3:0] kill_job,
    input logic pivot_request,
    input logic pivot_taken
);

  // A pivot never waits at the divider, the chain of the factorization runs through it
  a_pivot_first :
  assert property (@(posedge clk) disable iff (!rst_n) pivot_request |-> pivot_taken);

  // Cycles from a withdrawn block to its job's kill broadcast. dl_jobq drops
  // the block in the cycle after it marks the job killed, and the broadcast
  // follows one cycle later, or later still behind the kills of other jobs.
  localparam int WITHDRAW_BOUND = 20;

  // A block command stays put until taken, or is withdrawn when its job is
  // killed, ahead of the kill broadcast
  a_blk_stable :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid && !blk_ready |=> !blk_valid || $stable(
      {blk_job, blk_layers, blk_streams, blk_qm, blk_noise, blk_hentry}
  ));

  logic blk_waiting;
  logic [3:0] blk_job_last;
  logic [15:0] withdrawn_reg;
  int withdraw_age[16];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_waiting <= 1'b0;
      withdrawn_reg <= '0;
      for (int j = 0; j < 16; j++) withdraw_age[j] <= 0;
    end else begin
      blk_waiting  <= blk_valid && !blk_ready;
      blk_job_last <= blk_job;
      for (int j = 0; j < 16; j++) begin
        if (kill_valid && kill_job == j) withdrawn_reg[j] <= 1'b0;
        else if (blk_waiting && !blk_valid && blk_job_last == j) withdrawn_reg[j] <= 1'b1;
        withdraw_age[j] <= withdrawn_reg[j] ? withdraw_age[j] + 1 : 0;
      end
    end
  end

  for (genvar j = 0; j < 16; j++) begin : g_withdraw
    a_blk_withdrawn_killed :
    assert property (@(posedge clk) disable iff (!rst_n) withdraw_age[j] < WITHDRAW_BOUND);
  end

  // The SINR record stays put until taken
  a_sinr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) sinr_valid && !sinr_ready |=> sinr_valid && $stable(
      {sinr_data, sinr_block, sinr_job}
  ));

  // A slot is handed out only when free, and only held slots come back
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid && blk_ready |-> !slot_busy_reg[free_slot]);

  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_valid |-> slot_busy_reg[slot_free_slot]);

  // A block is taken only into a bank that dl_mf has released
  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid && blk_ready |-> mfb_free[bank_next_reg]);

  // Every broadcast of a block is out before its bank commit
  int lcf_count[8];
  int scf_count[8];
  logic [1:0] commit_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 8; s++) begin
        lcf_count[s] <= 0;
        scf_count[s] <= 0;
      end
      commit_bank <= 2'd0;
    end else begin
      if (lcf_valid) lcf_count[lcf_slot] <= lcf_count[lcf_slot] + 1;
      if (scf_valid) scf_count[scf_slot] <= scf_count[scf_slot] + 1;
      if (mfb_done_valid) begin
        lcf_count[mfb_done_slot] <= 0;
        scf_count[mfb_done_slot] <= 0;
        commit_bank <= commit_bank + 2'd1;
      end
    end
  end

  a_commit_after_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
    mfb_done_valid |-> lcf_count[mfb_done_slot] == 2 * N_LAYERS && scf_count[mfb_done_slot] == N_LAYERS);

  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) mfb_done_valid |-> mfb_done_bank == commit_bank);

  a_commit_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) mfb_done_valid |-> slot_busy_reg[mfb_done_slot]);

  // A killed block gets its slot back from dl_chan alone, exactly once
  a_free_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_valid |-> !slot_killed_reg[slot_free_slot]);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (kill_release & ~slot_busy_reg) == 8'h00);

  a_release_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_free_valid |-> !kill_release[slot_free_slot]);

  // A killed slot comes back exactly when its block's bank commit has gone
  // out and dl_mf has let that bank go in a later cycle, and never earlier.
  // How long that takes is up to dl_chan and dl_mf, and the testbench's cycle
  // watchdog catches a slot that never comes back.
  logic [1:0] slot_bank[8];
  logic [7:0] slot_committed;
  logic [7:0] slot_bank_back;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_committed <= '0;
      slot_bank_back <= '0;
    end else begin
      for (int s = 0; s < 8; s++) begin
        if (blk_valid && blk_ready && free_slot == 3'(s)) begin
          slot_bank[s] <= bank_next_reg;
          slot_committed[s] <= 1'b0;
          slot_bank_back[s] <= 1'b0;
        end else if (mfb_done_valid && mfb_done_slot == 3'(s)) begin
          slot_committed[s] <= 1'b1;
          slot_bank_back[s] <= 1'b0;
        end else if (slot_committed[s] && mfb_free[slot_bank[s]]) begin
          slot_bank_back[s] <= 1'b1;
        end
      end
    end
  end

  a_commit_bank :
  assert property (@(posedge clk) disable iff (!rst_n) mfb_done_valid |->
      mfb_done_bank == slot_bank[mfb_done_slot]);

  for (genvar s = 0; s < 8; s++) begin : g_kill_release
    a_kill_release_due :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_busy_reg[s] && slot_killed_reg[s] && slot_bank_back[s] |-> kill_release[s]);
    a_kill_release_early :
    assert property (@(posedge clk) disable iff (!rst_n)
      kill_release[s] |-> slot_committed[s] && slot_bank_back[s]);
  end

  // A slot is held from its bank commit, when REs start to refer to it,
  // until dl_soft frees it or, for a killed block, until dl_mf has let its
  // bank go after the commit. No broadcast and no commit goes to a held
  // slot. The dl_chan_slots proof proves the same properties.
  logic [7:0] held;
  logic [7:0] held_killed;
  logic [7:0] held_bank_back;
  logic [3:0] held_job[8];
  logic [1:0] held_bank[8];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      held_killed <= '0;
      held_bank_back <= '0;
    end else begin
      for (int s = 0; s < 8; s++) begin
        if (mfb_done_valid && mfb_done_slot == 3'(s)) begin
          held[s] <= 1'b1;
          held_killed[s] <= mfb_done_killed || (kill_valid && kill_job == mfb_done_job);
          held_bank_back[s] <= 1'b0;
          held_job[s] <= mfb_done_job;
          held_bank[s] <= mfb_done_bank;
        end else begin
          if ((slot_free_valid && slot_free_slot == 3'(s)) ||
              (held_killed[s] && held_bank_back[s])) begin
            held[s] <= 1'b0;
          end
          if (kill_valid && kill_job == held_job[s]) held_killed[s] <= 1'b1;
          if (mfb_free[held_bank[s]]) held_bank_back[s] <= 1'b1;
        end
      end
    end
  end

  a_lcf_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) lcf_valid |-> !held[lcf_slot]);
  a_scf_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) scf_valid |-> !held[scf_slot]);
  a_commit_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) mfb_done_valid |-> !held[mfb_done_slot]);

  // At most one singular pulse per block, ahead of the block's commit and with its job
  logic singular_pending;
  logic [3:0] singular_job;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      singular_pending <= 1'b0;
    end else if (chan_singular_valid) begin
      singular_pending <= 1'b1;
      singular_job <= chan_singular_job;
    end else if (mfb_done_valid) begin
      singular_pending <= 1'b0;
    end
  end

  a_singular_once :
  assert property (@(posedge clk) disable iff (!rst_n) chan_singular_valid |-> !singular_pending);
  a_singular_job :
  assert property (@(posedge clk) disable iff (!rst_n) mfb_done_valid && singular_pending |->
      mfb_done_job == singular_job);

endmodule

bind dl_chan dl_chan_checker #(
    .N_LAYERS(N_LAYERS)
) u_dl_chan_checker (
    .clk(clk),
    .rst_n(rst_n),
    .blk_valid(blk_valid),
    .blk_ready(blk_ready),
    .blk_job(blk_job),
    .blk_layers(blk_layers),
    .blk_streams(blk_streams),
    .blk_qm(blk_qm),
    .blk_noise(blk_noise),
    .blk_hentry(blk_hentry),
    .sinr_valid(sinr_valid),
    .sinr_ready(sinr_ready),
    .sinr_data(sinr_data),
    .sinr_block(sinr_block),
    .sinr_job(sinr_job),
    .slot_free_valid(slot_free_valid),
    .slot_free_slot(slot_free_slot),
    .slot_busy_reg(u_slots.slot_busy_reg),
    .free_slot(u_slots.free_slot_next),
    .lcf_valid(lcf_valid),
    .lcf_slot(lcf_slot),
    .scf_valid(scf_valid),
    .scf_slot(scf_slot),
    .mfb_done_valid(mfb_done_valid),
    .mfb_done_slot(mfb_done_slot),
    .mfb_done_bank(mfb_done_bank),
    .mfb_free(mfb_free),
    .bank_next_reg(u_slots.bank_next_reg),
    .slot_killed_reg(u_slots.slot_killed_reg),
    .kill_release(u_slots.kill_release),
    .mfb_done_job(mfb_done_job),
    .mfb_done_killed(mfb_done_killed),
    .chan_singular_valid(chan_singular_valid),
    .chan_singular_job(chan_singular_job),
    .kill_valid(kill_valid),
    .kill_job(kill_job),
    .pivot_request(ldl_rcp_valid),
    .pivot_taken(rcp_in_tag[RCP_TAG_W-1:IDX_W+1] == RK_PIVOT)
);
