// Formal wrapper of dl_chan: no block slot written again while a block holds it
`include "dl_defs.vh"

module dl_chan_slots_formal #(
    parameter int N_STREAMS = 4,
    parameter int N_LAYERS = 4,
    parameter int CHAN_MACS = 8
) (
    input logic clk,
    input logic blk_valid,
    input logic [`DL_JOB_W-1:0] blk_job,
    input logic [`DL_CELL_W-1:0] blk_cell,
    input logic [`DL_LAYERS_W-1:0] blk_layers,
    input logic [`DL_STREAMS_W-1:0] blk_streams,
    input logic [`DL_QM_VEC_W-1:0] blk_qm,
    input logic [`DL_LAYER_MASK_W-1:0] blk_tp,
    input logic blk_mode,
    input logic [`DL_CAP_W-1:0] blk_cap,
    input logic [`DL_NOISE_W-1:0] blk_noise,
    input logic [`DL_HENTRY_W-1:0] blk_hentry,
    input logic [`DL_BLOCK_TILES_W-1:0] blk_ntiles,
    input logic [`DL_PRB_W-1:0] blk_block,
    input logic [`DL_DATA_W-1:0] chan_h_data,
    input logic slot_free_valid,
    input logic [`DL_SLOT_W-1:0] slot_free_slot,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,
    input logic sinr_ready,
    input logic [`DL_CHAN_BANKS-1:0] mfb_free
);

  localparam int SLOTS = `DL_NBLOCK_SLOTS;

  logic rst_n;
  logic blk_ready;
  logic chan_h_rd;
  logic [`DL_HENTRY_W-1:0] chan_h_entry;
  logic [`DL_CHAN_H_BEAT_W-1:0] chan_h_beat;
  logic hdone_valid;
  logic [`DL_HENTRY_W-1:0] hdone_entry;
  logic lcf_valid;
  logic [`DL_SLOT_W-1:0] lcf_slot;
  logic [`DL_COORD_W-1:0] lcf_col;
  logic [2*N_LAYERS*`DL_GZ_W-1:0] lcf_gcol;
  logic [`DL_RCP_W-1:0] lcf_rcp_m;
  logic [`DL_RCP_E_W-1:0] lcf_rcp_e;
  logic scf_valid;
  logic [`DL_SLOT_W-1:0] scf_slot;
  logic [`DL_CHAN_LAYER_W-1:0] scf_layer;
  logic [`DL_GZ_W-2:0] scf_gpp;
  logic [`DL_RCP_W-1:0] scf_inv_mu_m;
  logic [`DL_RCP_E_W-1:0] scf_inv_mu_e;
  logic [`DL_RCP_W-1:0] scf_llr_m;
  logic [`DL_SCALE_E_W-1:0] scf_llr_e;
  logic [`DL_RCP_W-1:0] scf_inv_sigma2_m;
  logic [`DL_RCP_E_W-1:0] scf_inv_sigma2_e;
  logic sinr_valid;
  logic [`DL_JOB_W-1:0] sinr_job;
  logic [`DL_PRB_W-1:0] sinr_block;
  logic [`DL_CHAN_SINR_REC_W-1:0] sinr_data;
  logic chan_singular_valid;
  logic [`DL_JOB_W-1:0] chan_singular_job;
  logic mfh_wr_valid;
  logic [`DL_CHAN_BANK_W-1:0] mfh_wr_bank;
  logic [$clog2(N_LAYERS)-1:0] mfh_wr_row;
  logic mfh_wr_beat;
  logic [`DL_DATA_W-1:0] mfh_wr_data;
  logic mfg_wr_valid;
  logic [`DL_CHAN_BANK_W-1:0] mfg_wr_bank;
  logic [$clog2(N_LAYERS)-1:0] mfg_wr_row;
  logic [N_LAYERS*2*`DL_GZ_W+2*`DL_CHAN_C_EXP_W-1:0] mfg_wr_data;
  logic mfa_wr_valid;
  logic [`DL_CHAN_BANK_W-1:0] mfa_wr_bank;
  logic [$clog2(N_LAYERS)-1:0] mfa_wr_row;
  logic [N_LAYERS*2*`DL_A_W+`DL_CHAN_XSHIFT_W-1:0] mfa_wr_data;
  logic mfb_done_valid;
  logic [`DL_CHAN_BANK_W-1:0] mfb_done_bank;
  logic [`DL_JOB_W-1:0] mfb_done_job;
  logic [`DL_SLOT_W-1:0] mfb_done_slot;
  logic [`DL_LAYERS_W-1:0] mfb_done_layers;
  logic [`DL_QM_VEC_W-1:0] mfb_done_qm;
  logic [`DL_LAYER_MASK_W-1:0] mfb_done_tp;
  logic mfb_done_mode;
  logic [`DL_CAP_W-1:0] mfb_done_cap;
  logic [`DL_BLOCK_TILES_W-1:0] mfb_done_ntiles;
  logic [`DL_PRB_W-1:0] mfb_done_block;
  logic mfb_done_killed;

  dl_chan #(
      .N_STREAMS(N_STREAMS),
      .N_LAYERS(N_LAYERS),
      .CHAN_MACS(CHAN_MACS)
  ) u_chan (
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
      .kill_job(kill_job),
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

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  assign rst_n = !first_reg;

  // Shadow of every slot from its bank commit, when its REs start to refer
  // to it, until its release: dl_soft frees it after the last RE, or the
  // block was killed and dl_mf has let its bank go since the commit
  logic [SLOTS-1:0] held;
  logic [SLOTS-1:0] killed;
  logic [SLOTS-1:0] bank_back;
  logic [`DL_JOB_W-1:0] held_job[SLOTS];
  logic [`DL_CHAN_BANK_W-1:0] held_bank[SLOTS];

  wire [SLOTS-1:0] release_now = held & killed & bank_back;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      killed <= '0;
      bank_back <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (mfb_done_valid && mfb_done_slot == `DL_SLOT_W'(s)) begin
          held[s] <= 1'b1;
          killed[s] <= mfb_done_killed || (kill_valid && kill_job == mfb_done_job);
          bank_back[s] <= 1'b0;
          held_job[s] <= mfb_done_job;
          held_bank[s] <= mfb_done_bank;
        end else begin
          if ((slot_free_valid && slot_free_slot == `DL_SLOT_W'(s)) || release_now[s]) held[s] <= 1'b0;
          if (kill_valid && kill_job == held_job[s]) killed[s] <= 1'b1;
          if (mfb_free[held_bank[s]]) bank_back[s] <= 1'b1;
        end
      end
    end
  end

  // dl_soft frees only a slot whose block has committed and not been released
  always_comb begin
    if (!first_reg) assume (!slot_free_valid || held[slot_free_slot]);
  end

  // No coefficient broadcast and no bank commit for a slot while a block holds it
  a_lcf_free :
  assert property (@(posedge clk) first_reg || !lcf_valid || !held[lcf_slot]);
  a_scf_free :
  assert property (@(posedge clk) first_reg || !scf_valid || !held[scf_slot]);
  a_commit_free :
  assert property (@(posedge clk) first_reg || !mfb_done_valid || !held[mfb_done_slot]);

  // Helper invariants for the induction, on the unit's own state: the slot
  // of each stage's block is allocated, distinct and not yet held, and a
  // held slot is allocated, committed and marked as the shadow marks it
  logic [SLOTS-1:0] busy;
  logic [SLOTS-1:0] committed;
  logic [SLOTS-1:0] killed_rtl;
  logic [SLOTS-1:0] banked;
  logic f_live;
  logic l_live;
  logic p_live;
  logic [`DL_SLOT_W-1:0] f_slot;
  logic [`DL_SLOT_W-1:0] l_slot;
  logic [`DL_SLOT_W-1:0] p_slot;
  logic [SLOTS-1:0] same_job;
  logic [SLOTS-1:0] same_bank;
  logic f_owner;
  logic l_owner;
  logic p_owner;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      same_job[s] = held_job[s] == u_chan.u_slots.slot_job_reg[s];
      same_bank[s] = held_bank[s] == u_chan.u_slots.slot_bank_reg[s];
    end
    f_owner = u_chan.f_job_reg == u_chan.u_slots.slot_job_reg[f_slot] &&
        u_chan.f_bank_reg == u_chan.u_slots.slot_bank_reg[f_slot];
    l_owner = u_chan.l_job_reg == u_chan.u_slots.slot_job_reg[l_slot] &&
        u_chan.l_bank_reg == u_chan.u_slots.slot_bank_reg[l_slot];
    p_owner = u_chan.u_result.p_job_reg == u_chan.u_slots.slot_job_reg[p_slot] &&
        u_chan.u_result.p_bank_reg == u_chan.u_slots.slot_bank_reg[p_slot];
    busy = u_chan.u_slots.slot_busy_reg;
    committed = u_chan.u_slots.slot_committed_reg;
    killed_rtl = u_chan.u_slots.slot_killed_reg;
    banked = u_chan.u_slots.slot_banked_reg;
    f_live = u_chan.f_state_reg != 2'd0;
    l_live = u_chan.l_busy_reg;
    p_live = u_chan.p_start_reg || u_chan.u_result.u_post.state_reg != 3'd0;
    f_slot = u_chan.f_slot_reg;
    l_slot = u_chan.l_slot_reg;
    p_slot = u_chan.u_result.p_slot_reg;
  end

  h_stage_f :
  assert property (@(posedge clk) first_reg || !f_live ||
      (busy[f_slot] && !committed[f_slot] && !held[f_slot] && f_owner));
  h_stage_l :
  assert property (@(posedge clk) first_reg || !l_live ||
      (busy[l_slot] && !committed[l_slot] && !held[l_slot] && l_owner &&
       (!f_live || f_slot != l_slot)));
  h_stage_p :
  assert property (@(posedge clk) first_reg || !p_live ||
      (busy[p_slot] && !committed[p_slot] && !held[p_slot] && p_owner &&
       (!f_live || f_slot != p_slot) &&
       (!l_live || l_slot != p_slot)));

  h_coef_l :
  assert property (@(posedge clk) first_reg || !(u_chan.u_coef.busy_reg || u_chan.u_coef.lcf_valid_reg) ||
      (l_live && !u_chan.u_coef.done_reg));

  for (genvar s = 0; s < SLOTS; s++) begin : g_held
    h_held :
    assert property (@(posedge clk) first_reg || !held[s] ||
        (busy[s] && committed[s] && same_job[s] && same_bank[s] && (!killed_rtl[s] || killed[s]) &&
         (banked[s] || bank_back[s])));
  end

endmodule
