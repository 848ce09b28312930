// Bound assertions of dl_mf: handshakes, bank ownership and coefficient order

module dl_mf_checker #(
    parameter int N_LAYERS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic iq_valid,
    input logic iq_ready,
    input logic [511:0] iq_data,
    input logic iq_first,
    input logic iq_last,
    input logic [7:0] iq_re,
    input logic [3:0] iq_job,
    input logic [5:0] iq_tag,
    input logic mre_valid,
    input logic mre_ready,
    input logic [3:0] mre_job,
    input logic [2:0] mre_slot,
    input logic [5:0] mre_tag,
    input logic [7:0] mre_re,
    input logic mre_last_of_block,
    input logic [2*N_LAYERS*34-1:0] mre_z,
    input logic [2*N_LAYERS*5-1:0] mre_d,
    input logic [2*N_LAYERS*16-1:0] mre_x,
    input logic [3:0] bank_full_reg,
    input logic mfh_wr_valid,
    input logic [1:0] mfh_wr_bank,
    input logic mfg_wr_valid,
    input logic [1:0] mfg_wr_bank,
    input logic mfa_wr_valid,
    input logic [1:0] mfa_wr_bank,
    input logic mfb_done_valid,
    input logic [1:0] mfb_done_bank,
    input logic beat_go,
    input logic in_re,
    input logic [1:0] h_bank,
    input logic h_first,
    input logic [1:0] read_bank_reg,
    input logic [3:0] read_bank_job,
    input logic read_bank_killed,
    input logic kill_valid,
    input logic [3:0] kill_job,
    input logic c_wr_en,
    input logic gtx_wr_en,
    input logic [2:0] wr_ctx,
    input logic layer_x,
    input logic [2:0] layer_ctx,
    input logic gd_valid,
    input logic [2:0] gd_ctx,
    input logic gd_ahead_valid,
    input logic [2:0] gd_ahead_ctx,
    input logic gd_out_valid,
    input logic [2:0] gd_out_ctx,
    input logic retire,
    input logic [2:0] retire_ptr_reg
);

  // IQ beats and REs stay put until taken, or until a kill of their job. dl_tile
  // registers the kill, so it withdraws a beat one cycle after the broadcast.
  logic [3:0] iq_job_last;
  logic kill_landed;
  logic [3:0] kill_landed_job;
  always_ff @(posedge clk) begin
    iq_job_last <= iq_job;
    kill_landed <= rst_n && kill_valid;
    kill_landed_job <= kill_job;
  end
  wire iq_withdrawn = kill_landed && kill_landed_job == iq_job_last;

  a_iq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    iq_valid && !iq_ready |=> iq_withdrawn || iq_valid && $stable(
      {iq_data, iq_first, iq_last, iq_re, iq_job, iq_tag}
  ));

  a_mre_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mre_valid && !mre_ready && !(kill_valid && kill_job == mre_job) |=> mre_valid && $stable(
      {mre_job, mre_slot, mre_tag, mre_re, mre_last_of_block, mre_z, mre_d, mre_x}
  ));

  // dl_mf registers the kill, so an RE of the job can still be offered in the
  // kill cycle but never in the cycle after
  a_mre_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |=> !(mre_valid && mre_job == $past(
      kill_job
  )));

  // dl_mf takes a beat without comparing its job with the kill, so no beat of
  // the killed job is taken in the cycle after the broadcast
  a_beat_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
    iq_valid && iq_ready |-> !(kill_landed && kill_landed_job == iq_job));

  // dl_chan writes and commits only banks that hold no live block
  a_h_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) mfh_wr_valid |-> !bank_full_reg[mfh_wr_bank]);

  a_g_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) mfg_wr_valid |-> !bank_full_reg[mfg_wr_bank]);

  a_a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) mfa_wr_valid |-> !bank_full_reg[mfa_wr_bank]);

  a_commit_free :
  assert property (@(posedge clk) disable iff (!rst_n) mfb_done_valid |-> !bank_full_reg[mfb_done_bank]);

  // An RE enters the array only after its block's coefficients are committed
  a_coefficients_first :
  assert property (@(posedge clk) disable iff (!rst_n) beat_go |-> bank_full_reg[read_bank_reg]);

  // A tile pairs only with a live block of its own job
  a_pair_job :
  assert property (@(posedge clk) disable iff (!rst_n) beat_go |-> iq_job == read_bank_job && !read_bank_killed);

  // Context RAMs: the early G d0 tag names the result of the next cycle, and
  // no context word is written in the cycle it is read
  a_gd_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    gd_ahead_valid |=> gd_out_valid && gd_out_ctx == $past(
      gd_ahead_ctx
  ));

  a_c_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    gd_ahead_valid && c_wr_en |-> wr_ctx != gd_ahead_ctx);

  a_gtx_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    gd_ahead_valid && gtx_wr_en |-> wr_ctx != gd_ahead_ctx);

  // d0 leaves the layers two cycles after the A product leaves the array, and
  // G d0 takes it from there at the earliest, so it never reads d0 while the
  // A product is still in the layers' input registers
  a_d_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) gd_valid && layer_x |-> layer_ctx != gd_ctx);

  // The H read address takes the beat index from a copy of in_re_reg instead
  // of iq_first, and the bank from a copy of the read bank
  a_beat_index :
  assert property (@(posedge clk) disable iff (!rst_n) beat_go |-> iq_first == !in_re);

  a_h_address :
  assert property (@(posedge clk) disable iff (!rst_n) h_bank == read_bank_reg && h_first == !in_re);

  // dl_mf writes H a cycle late, so dl_chan must not write H into a bank in
  // the cycle it commits it
  a_h_write_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    mfh_wr_valid && mfb_done_valid |-> mfh_wr_bank != mfb_done_bank);

  a_z_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    gd_out_valid && retire |-> gd_out_ctx != retire_ptr_reg);

endmodule

bind dl_mf dl_mf_checker #(
    .N_LAYERS(N_LAYERS)
) u_dl_mf_checker (
    .clk(clk),
    .rst_n(rst_n),
    .iq_valid(iq_valid),
    .iq_ready(iq_ready),
    .iq_data(iq_data),
    .iq_first(iq_first),
    .iq_last(iq_last),
    .iq_re(iq_re),
    .iq_job(iq_job),
    .iq_tag(iq_tag),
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
    .bank_full_reg(bank_full_reg),
    .mfh_wr_valid(mfh_wr_valid),
    .mfh_wr_bank(mfh_wr_bank),
    .mfg_wr_valid(mfg_wr_valid),
    .mfg_wr_bank(mfg_wr_bank),
    .mfa_wr_valid(mfa_wr_valid),
    .mfa_wr_bank(mfa_wr_bank),
    .mfb_done_valid(mfb_done_valid),
    .mfb_done_bank(mfb_done_bank),
    .beat_go(beat_go),
    .in_re(in_re_reg),
    .h_bank(h_rd_bank_reg),
    .h_first(h_rd_first_reg),
    .read_bank_reg(read_bank_reg),
    .read_bank_job(bank_job_reg[read_bank_reg]),
    .read_bank_killed(bank_killed_reg[read_bank_reg]),
    .kill_valid(kill_valid),
    .kill_job(kill_job),
    .c_wr_en(u_z0.c_wr_en),
    .gtx_wr_en(u_z0.gtx_wr_en),
    .wr_ctx(u_z0.wr_ctx),
    .layer_x(layer_x),
    .layer_ctx(layer_ctx_reg),
    .gd_valid(gd_valid_reg),
    .gd_ctx(gd_ctx_reg),
    .gd_ahead_valid(u_z0.gd_ahead_valid),
    .gd_ahead_ctx(u_z0.gd_ahead_ctx),
    .gd_out_valid(gd_out_valid),
    .gd_out_ctx(gd_out_ctx),
    .retire(retire),
    .retire_ptr_reg(retire_ptr_reg)
);
