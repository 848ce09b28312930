// Bound checker of dl_soft: LLR stream handshake, block slot use and RE reports
`include "dl_defs.vh"

module dl_soft_checker #(
    parameter int N_LAYERS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,

    input logic scf_valid,
    input logic [`DL_SLOT_W-1:0] scf_slot,

    input logic lre_valid,
    input logic lre_ready,
    input logic [`DL_JOB_W-1:0] lre_job,
    input logic [`DL_SLOT_W-1:0] lre_slot,
    input logic [`DL_TAG_W-1:0] lre_tag,
    input logic [`DL_RE_W-1:0] lre_re,
    input logic lre_last_of_block,

    input logic llr_valid,
    input logic llr_ready,
    input logic [`DL_JOB_W-1:0] llr_job,
    input logic [`DL_TAG_W-1:0] llr_tag,
    input logic [`DL_RE_W-1:0] llr_re,
    input logic [N_LAYERS*64-1:0] llr_data,

    input logic slot_free_valid,
    input logic [`DL_SLOT_W-1:0] slot_free_slot,
    input logic racc_valid,
    input logic [`DL_JOB_W-1:0] racc_job
);

  localparam int N_SLOTS = `DL_NBLOCK_SLOTS;

  wire llr_killed = kill_valid && (kill_job == llr_job);

  a_llr_held :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && !llr_ready |=>
      llr_killed || (llr_valid && $stable(
      {llr_job, llr_tag, llr_re, llr_data}
  )));

  a_llr_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> !llr_killed);

  // LLR bytes never take the value -128
  logic clip_ok;
  always_comb begin
    clip_ok = 1'b1;
    for (int k = 0; k < N_LAYERS * 8; k++) if (llr_data[8*k+:8] == 8'h80) clip_ok = 1'b0;
  end

  a_llr_clipped :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> clip_ok);

  a_racc_follows :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_ready |=>
      racc_valid && racc_job == $past(
      llr_job
  ));
  a_racc_only :
  assert property (@(posedge clk) disable iff (!rst_n) racc_valid |-> $past(
      llr_valid && llr_ready
  ));

  // Block slots: REs of each slot resident dl_soft, and whether the last of
  // the block has come in. The slot of an RE is looked up by its tag.
  int resident[N_SLOTS];
  logic last_in[N_SLOTS];
  logic [`DL_JOB_W-1:0] slot_job[N_SLOTS];
  logic [`DL_SLOT_W-1:0] slot_of[1<<(`DL_TAG_W+`DL_RE_W)];

  wire enter = lre_valid && lre_ready && !(kill_valid && kill_job == lre_job);
  wire leave = llr_valid && llr_ready;
  wire [`DL_SLOT_W-1:0] leave_slot = slot_of[{llr_tag, llr_re}];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        resident[s] <= 0;
        last_in[s]  <= 1'b0;
      end
    end else begin
      for (int s = 0; s < N_SLOTS; s++) begin
        if (kill_valid && slot_job[s] == kill_job && !(enter && lre_slot == `DL_SLOT_W'(s))) begin
          resident[s] <= 0;
          last_in[s]  <= 1'b0;
        end else begin
          resident[s] <= resident[s] + int'(enter && lre_slot == `DL_SLOT_W'(s)) - int'(leave && leave_slot == `DL_SLOT_W'(s));
          if (enter && lre_slot == `DL_SLOT_W'(s) && lre_last_of_block) last_in[s] <= 1'b1;
          else if (slot_free_valid && slot_free_slot == `DL_SLOT_W'(s)) last_in[s] <= 1'b0;
        end
      end
      if (enter) slot_job[lre_slot] <= lre_job;
    end
  end

  always_ff @(posedge clk) begin
    if (enter) slot_of[{lre_tag, lre_re}] <= lre_slot;
  end

  a_scf_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) scf_valid |-> resident[scf_slot] == 0);
  a_release_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_valid |->
      resident[slot_free_slot] == 0 && last_in[slot_free_slot]);

endmodule

// The checker follows the kill as dl_soft registers it on entry
bind dl_soft dl_soft_checker #(
    .N_LAYERS(N_LAYERS)
) u_dl_soft_checker (
    .clk(clk),
    .rst_n(rst_n),
    .kill_valid(kill_valid_reg),
    .kill_job(kill_job_reg),
    .scf_valid(scf_valid),
    .scf_slot(scf_slot),
    .lre_valid(lre_valid),
    .lre_ready(lre_ready),
    .lre_job(lre_job),
    .lre_slot(lre_slot),
    .lre_tag(lre_tag),
    .lre_re(lre_re),
    .lre_last_of_block(lre_last_of_block),
    .llr_valid(llr_valid),
    .llr_ready(llr_ready),
    .llr_job(llr_job),
    .llr_tag(llr_tag),
    .llr_re(llr_re),
    .llr_data(llr_data),
    .slot_free_valid(slot_free_valid),
    .slot_free_slot(slot_free_slot),
    .racc_valid(racc_valid),
    .racc_job(racc_job)
);
