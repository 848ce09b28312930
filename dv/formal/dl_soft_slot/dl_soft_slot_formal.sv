// Formal wrapper of dl_soft: a block's slot is freed once, after its last RE leaves
`include "dl_defs.vh"

module dl_soft_slot_formal #(
    parameter int N_LAYERS = 2,
    parameter int N_LANES = 2 * N_LAYERS
) (
    input logic track,
    input logic [`DL_TAG_W+`DL_RE_W-1:0] ident,
    input logic [`DL_SLOT_W-1:0] slot,
    input logic clk,
    input logic scf_valid,
    input logic [`DL_SLOT_W-1:0] scf_slot,
    input logic [3:0] scf_layer,
    input logic [`DL_GZ_W-2:0] scf_gpp,
    input logic [`DL_RCP_W-1:0] scf_inv_mu_m,
    input logic [`DL_RCP_E_W-1:0] scf_inv_mu_e,
    input logic [`DL_RCP_W-1:0] scf_llr_m,
    input logic [`DL_SCALE_E_W-1:0] scf_llr_e,
    input logic [`DL_RCP_W-1:0] scf_inv_sigma2_m,
    input logic [`DL_RCP_E_W-1:0] scf_inv_sigma2_e,
    input logic lre_valid,
    input logic [`DL_JOB_W-1:0] lre_job,
    input logic [`DL_SLOT_W-1:0] lre_slot,
    input logic [`DL_TAG_W-1:0] lre_tag,
    input logic [`DL_RE_W-1:0] lre_re,
    input logic lre_mode,
    input logic [`DL_LAYER_MASK_W-1:0] lre_tp,
    input logic [`DL_QM_VEC_W-1:0] lre_qm,
    input logic [`DL_LAYERS_W-1:0] lre_layers,
    input logic [`DL_CAP_W-1:0] lre_cap,
    input logic lre_last_of_block,
    input logic lre_last_of_tile,
    input logic [N_LANES*`DL_Z_W-1:0] lre_z,
    input logic [N_LANES*`DL_D_W-1:0] lre_d,
    input logic [N_LANES*`DL_X_W-1:0] lre_x,
    input logic lre_searched,
    input logic lre_degraded,
    input logic [`DL_ITERS_W-1:0] lre_iters,
    input logic llr_ready,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job
);

  localparam int LATENCY = 9;
  localparam int DEPTH = 8;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int TAGS_W = `DL_JOB_W + `DL_SLOT_W + `DL_TAG_W + `DL_RE_W + `DL_LAYERS_W + 1 +
      `DL_ITERS_W + 1;
  localparam int RESULT_W = TAGS_W + N_LAYERS * `DL_RE_LLR_W;
  localparam int LAST_BIT = `DL_ITERS_W + 1;
  localparam int IDENT_LSB = `DL_ITERS_W + 2 + `DL_LAYERS_W;
  localparam int SLOT_LSB = IDENT_LSB + `DL_TAG_W + `DL_RE_W;
  localparam int JOB_LSB = SLOT_LSB + `DL_SLOT_W;

  logic rst_n;
  logic lre_ready;
  logic llr_valid;
  logic [`DL_JOB_W-1:0] llr_job;
  logic [`DL_TAG_W-1:0] llr_tag;
  logic [`DL_RE_W-1:0] llr_re;
  logic [N_LAYERS*`DL_RE_LLR_W-1:0] llr_data;
  logic slot_free_valid;
  logic [`DL_SLOT_W-1:0] slot_free_slot;
  logic racc_valid;
  logic [`DL_JOB_W-1:0] racc_job;
  logic [`DL_ITERS_W-1:0] racc_iters;
  logic racc_degraded;

  dl_soft #(
      .N_LAYERS(N_LAYERS),
      .N_LANES(N_LANES)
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

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  assign rst_n = !first_reg;

  // The tracked slot is fixed for the run. The tracked RE is the last RE of
  // a block in that slot and carries an identity (tag and RE index) no
  // other RE carries.
  logic [`DL_TAG_W+`DL_RE_W-1:0] ident_reg;
  logic [`DL_SLOT_W-1:0] track_slot;

  always_ff @(posedge clk) begin
    ident_reg <= ident;
    track_slot <= slot;
  end

  typedef enum logic [1:0] {
    T_NONE,
    T_IN,
    T_GONE
  } where_t;

  where_t where;
  logic [`DL_JOB_W-1:0] track_job;
  logic kill_last;
  logic [`DL_JOB_W-1:0] kill_job_last;

  wire accept = lre_valid && lre_ready;
  wire take_tracked = accept && track && where == T_NONE;
  wire killed_now = kill_valid && kill_job == track_job;
  wire leave = llr_valid && llr_ready && {llr_tag, llr_re} == ident;
  wire take_dropped = (kill_valid && kill_job == lre_job) || (kill_last && kill_job_last == lre_job);

  always_ff @(posedge clk) begin
    kill_last <= rst_n && kill_valid;
    kill_job_last <= kill_job;
    if (!rst_n) begin
      where <= T_NONE;
    end else begin
      case (where)
        T_NONE: begin
          if (take_tracked) begin
            where <= take_dropped ? T_GONE : T_IN;
            track_job <= lre_job;
          end
        end
        T_IN: if (leave || killed_now) where <= T_GONE;
        default: where <= T_GONE;
      endcase
    end
  end

  // dl_chan gives a slot one block at a time and dl_las passes a block's
  // last RE after all its others, so no RE of a slot enters while the last
  // RE of the slot's block is inside, until the slot is freed or the block's
  // kill has reached dl_soft
  logic last_in;
  logic [`DL_JOB_W-1:0] last_job;

  wire free_tracked = slot_free_valid && slot_free_slot == track_slot;
  wire enter_slot = accept && lre_slot == track_slot;
  wire last_killed = kill_last && kill_job_last == last_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_in <= 1'b0;
    end else if (enter_slot && lre_last_of_block && !take_dropped) begin
      last_in <= 1'b1;
      last_job <= lre_job;
    end else if (free_tracked || last_killed) begin
      last_in <= 1'b0;
    end
  end

  always_comb begin
    if (!first_reg) begin
      assume (ident == ident_reg && slot == track_slot);
      assume (!accept || ({lre_tag, lre_re} == ident) == take_tracked);
      assume (!take_tracked || (lre_last_of_block && lre_slot == track_slot));
      assume (!enter_slot || !last_in || free_tracked || last_killed);
    end
  end

  // The slot is not freed while its last RE is inside, and it is freed in
  // the cycle after that RE leaves. The RE leaves once, with its job.
  logic left_reg;

  always_ff @(posedge clk) left_reg <= rst_n && where == T_IN && leave;

  a_not_early :
  assert property (@(posedge clk) first_reg || where != T_IN || !free_tracked);
  a_freed :
  assert property (@(posedge clk) first_reg || !left_reg || free_tracked);
  a_leave :
  assert property (@(posedge clk) first_reg || !(llr_valid && {llr_tag, llr_re} == ident) ||
      (where == T_IN && llr_job == track_job));

  // Helper invariants for the induction. Every place an RE can be: the
  // hold register, the second pass in each pipeline stage, the queue's head
  // slots, its RAM read in flight and its RAM from the read pointer.
  localparam int PLACES = 1 + LATENCY + 2 + 1 + DEPTH;

  logic [TAGS_W-1:0] place_tags[PLACES];
  logic [PLACES-1:0] place_live;
  logic window_ok;
  logic kill_pending;

  always_comb begin
    for (int p = 0; p < PLACES; p++) begin
      place_tags[p] = '0;
      place_live[p] = 1'b0;
    end
    place_tags[0] = u_soft.hold_tags;
    place_live[0] = u_soft.hold_valid_reg;
    for (int k = 1; k <= LATENCY; k++) begin
      place_tags[k] = u_soft.pipe_tags_reg[(k-1)*TAGS_W+:TAGS_W];
      place_live[k] = u_soft.pipe_valid_reg[k] && u_soft.pipe_pass_reg[k];
    end
    for (int k = 0; k < 2; k++) begin
      place_tags[LATENCY+1+k] = u_soft.u_queue.head_reg[k][RESULT_W-1-:TAGS_W];
      place_live[LATENCY+1+k] = k < int'(u_soft.u_queue.head_count_reg) ?
          u_soft.u_queue.head_live_reg[u_soft.u_queue.head_rd_reg ^ 1'(k)] : 1'b0;
      if (k < int'(u_soft.u_queue.head_count_reg)) begin
        place_tags[LATENCY+1+k] =
            u_soft.u_queue.head_reg[u_soft.u_queue.head_rd_reg ^ 1'(k)][RESULT_W-1-:TAGS_W];
      end
    end
    place_tags[LATENCY+3] = u_soft.u_queue.ram_data[RESULT_W-1-:TAGS_W];
    place_live[LATENCY+3] = u_soft.u_queue.pending_reg && u_soft.u_queue.pending_live_reg;
    window_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      logic [ADDR_W-1:0] entry;
      entry = u_soft.u_queue.rd_ptr_reg + ADDR_W'(i);
      place_tags[LATENCY+4+i] = u_soft.u_queue.u_ram.mem[entry][RESULT_W-1-:TAGS_W];
      place_live[LATENCY+4+i] = i < int'(u_soft.u_queue.stored_reg) && u_soft.u_queue.live_reg[entry];
      if (i < int'(u_soft.u_queue.stored_reg) &&
          u_soft.u_queue.job_reg[entry] != u_soft.u_queue.u_ram.mem[entry][RESULT_W-1-:`DL_JOB_W]) begin
        window_ok = 1'b0;
      end
    end
    kill_pending = u_soft.kill_valid_reg && u_soft.kill_job_reg == track_job;
  end

  logic [PLACES-1:0] place_ident;
  logic [PLACES-1:0] place_owner;
  logic [PLACES-1:0] place_slot_last;
  logic [PLACES-1:0] place_dying;

  always_comb begin
    for (int p = 0; p < PLACES; p++) begin
      place_ident[p] = place_live[p] && place_tags[p][IDENT_LSB+:`DL_TAG_W+`DL_RE_W] == ident;
      place_owner[p] = place_tags[p][SLOT_LSB+:`DL_SLOT_W] == track_slot &&
          place_tags[p][JOB_LSB+:`DL_JOB_W] == track_job && place_tags[p][LAST_BIT];
      place_slot_last[p] = place_live[p] && place_tags[p][SLOT_LSB+:`DL_SLOT_W] == track_slot &&
          place_tags[p][LAST_BIT];
      place_dying[p] = u_soft.kill_valid_reg &&
          place_tags[p][JOB_LSB+:`DL_JOB_W] == u_soft.kill_job_reg;
    end
  end

  h_queue :
  assert property (@(posedge clk) first_reg || (u_soft.u_queue.stored_reg <= DEPTH &&
      u_soft.u_queue.wr_ptr_reg == u_soft.u_queue.rd_ptr_reg + ADDR_W'(u_soft.u_queue.stored_reg) &&
      u_soft.u_queue.head_count_reg <= 2'd2 &&
      u_soft.u_queue.head_wr_reg == (u_soft.u_queue.head_rd_reg ^ u_soft.u_queue.head_count_reg[0]) &&
      window_ok && 32'(u_soft.queue_used) + 32'(u_soft.in_flight) <= DEPTH + 2 &&
      (!u_soft.hold_pass_reg || u_soft.hold_valid_reg)));
  h_inside :
  assert property (@(posedge clk) first_reg || where != T_IN ||
      (place_ident != '0 && (place_ident & (place_ident - 1'b1)) == '0 &&
       (place_ident & ~place_owner) == '0 && !kill_pending &&
       last_in && last_job == track_job));
  h_outside :
  assert property (@(posedge clk) first_reg || where == T_IN ||
      (place_ident & ~place_dying) == '0);
  // Besides the tracked RE, the only last RE of the slot inside is the one
  // the neighbours' shadow knows, unless its kill is landing
  logic [PLACES-1:0] place_known;

  always_comb begin
    for (int p = 0; p < PLACES; p++) begin
      place_known[p] = where != T_IN && last_in && place_tags[p][JOB_LSB+:`DL_JOB_W] == last_job;
    end
  end

  wire [PLACES-1:0] slot_lasts = place_slot_last & ~place_dying;

  h_last_one :
  assert property (@(posedge clk) first_reg || ((slot_lasts & (slot_lasts - 1'b1)) == '0 &&
      (slot_lasts & ~place_known & ~(where == T_IN ? place_ident : '0)) == '0));

endmodule
