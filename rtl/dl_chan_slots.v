// Block slots of dl_chan and the kill marks on them
//
// A block takes the lowest free slot when dl_chan accepts it and a bank in
// round-robin order. A kill marks every busy slot of its job, and the REs of
// a killed block never reach dl_soft, so we release such a slot here once its
// bank commit has gone out and dl_mf has let the bank go.
`include "dl_defs.vh"

module dl_chan_slots (
    input wire clk,
    input wire rst_n,

    input wire accept,
    input wire [`DL_JOB_W-1:0] blk_job,
    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,
    input wire slot_free_valid,
    input wire [`DL_SLOT_W-1:0] slot_free_slot,
    input wire [`DL_CHAN_BANKS-1:0] mfb_free,
    input wire mfb_done_valid,
    input wire [`DL_SLOT_W-1:0] mfb_done_slot,
    input wire [`DL_JOB_W-1:0] mfb_done_job,

    output wire [`DL_SLOT_W-1:0] free_slot,
    output wire slots_full,
    output wire [`DL_CHAN_BANK_W-1:0] bank_next,
    output wire mfb_done_killed,
    output wire kill_seen,
    output wire [`DL_JOB_W-1:0] kill_seen_job,
    output wire [`DL_NBLOCK_SLOTS-1:0] slot_killed
);

  localparam SLOTS = `DL_NBLOCK_SLOTS;
  localparam BANK_W = `DL_CHAN_BANK_W;

  integer k;

  // Block slots
  reg [SLOTS-1:0] slot_busy_reg;
  reg [`DL_SLOT_W-1:0] free_slot_next;

  always @(*) begin
    free_slot_next = {`DL_SLOT_W{1'b0}};
    for (k = SLOTS - 1; k >= 0; k = k - 1) begin
      if (!slot_busy_reg[k]) begin
        free_slot_next = k[`DL_SLOT_W-1:0];
      end
    end
  end

  reg [BANK_W-1:0] bank_next_reg;

  // Kill broadcast, registered on entry
  reg kill_seen_reg;
  reg [`DL_JOB_W-1:0] kill_seen_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_seen_reg <= 1'b0;
    end else begin
      kill_seen_reg <= kill_valid;
    end
    kill_seen_job_reg <= kill_job;
  end

  // Killed blocks
  //
  // The REs of a killed block are dropped on the way and never free its slot
  // in dl_soft, so we release the slot here instead. A slot is marked at the
  // kill unless dl_soft frees it in that cycle. It is released once its bank
  // commit has gone out and dl_mf has let the bank go, and by then the kill
  // has cleared every RE of the block from dl_las and dl_soft.
  reg [`DL_JOB_W-1:0] slot_job_reg[0:SLOTS-1];
  reg [BANK_W-1:0] slot_bank_reg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_killed_reg;
  reg [SLOTS-1:0] slot_committed_reg;
  reg [SLOTS-1:0] slot_banked_reg;
  reg [SLOTS-1:0] soft_free;
  reg [SLOTS-1:0] kill_hit;
  reg [SLOTS-1:0] bank_gone;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      soft_free[k] = slot_free_valid && (slot_free_slot == k[`DL_SLOT_W-1:0]);
      kill_hit[k]  = kill_seen_reg && (slot_job_reg[k] == kill_seen_job_reg);
      bank_gone[k] = mfb_free[slot_bank_reg[k]];
    end
  end

  wire [SLOTS-1:0] kill_release = slot_busy_reg & slot_killed_reg & slot_committed_reg & ~slot_banked_reg;
  wire [SLOTS-1:0] alloc = accept ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << free_slot_next) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] commit = mfb_done_valid ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << mfb_done_slot) : {SLOTS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg <= {SLOTS{1'b0}};
      slot_killed_reg <= {SLOTS{1'b0}};
      slot_committed_reg <= {SLOTS{1'b0}};
      slot_banked_reg <= {SLOTS{1'b0}};
      bank_next_reg <= {BANK_W{1'b0}};
    end else begin
      slot_busy_reg <= (slot_busy_reg & ~soft_free & ~kill_release) | alloc;
      slot_killed_reg <= (slot_killed_reg & ~alloc) | (slot_busy_reg & kill_hit & ~soft_free & ~kill_release) |
          (alloc & {SLOTS{kill_seen_reg && (kill_seen_job_reg == blk_job)}});
      slot_committed_reg <= (slot_committed_reg & ~alloc) | commit;
      slot_banked_reg <= (slot_banked_reg & ~bank_gone) | commit;
      if (accept) begin
        bank_next_reg <= bank_next_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      slot_job_reg[free_slot_next]  <= blk_job;
      slot_bank_reg[free_slot_next] <= bank_next_reg;
    end
  end

  assign mfb_done_killed = slot_killed_reg[mfb_done_slot] ||
      (kill_seen_reg && (kill_seen_job_reg == mfb_done_job));

  assign free_slot = free_slot_next;
  assign slots_full = slot_busy_reg == {SLOTS{1'b1}};
  assign bank_next = bank_next_reg;
  assign kill_seen = kill_seen_reg;
  assign kill_seen_job = kill_seen_job_reg;
  assign slot_killed = slot_killed_reg;

endmodule
