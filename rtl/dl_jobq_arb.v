// Cell arbiters: read commands, completions, ring errors and the kill broadcast
//
// The eight cells of dl_jobq compete here for the read command port of
// dl_dma, the completion port of dl_cmpl and the ring error report of
// dl_regs, each with a registered output. Reads and completions go round
// robin, with urgent reads of idle cells first, and ring errors and kill
// requests leave one per cycle, lowest cell or job first.

`include "dl_defs.vh"

module dl_jobq_arb (
    input wire clk,
    input wire rst_n,

    input wire [`DL_NCELLS*`DL_ADDR_W-1:0] cell_win_base,
    input wire [`DL_NCELLS*`DL_ADDR_W-1:0] cell_win_limit,

    // Read requests of the cells
    input  wire [             `DL_NCELLS-1:0] rq_valid,
    input  wire [             `DL_NCELLS-1:0] rq_urgent,
    input  wire [ `DL_NCELLS*`DL_DEST_W-1:0] cell_rq_dest,
    input  wire [ `DL_NCELLS*`DL_ADDR_W-1:0] cell_rq_addr,
    input  wire [`DL_NCELLS*`DL_BEATS_W-1:0] cell_rq_beats,
    input  wire [  `DL_NCELLS*`DL_JOB_W-1:0] cell_rq_job,
    input  wire [             `DL_NCELLS-1:0] h_fill_entry,
    output reg  [             `DL_NCELLS-1:0] rq_grant,

    // Read commands to dl_dma
    output wire                        rdc_valid,
    input  wire                        rdc_ready,
    output wire [      `DL_ADDR_W-1:0] rdc_addr,
    output wire [     `DL_BEATS_W-1:0] rdc_beats,
    output wire [      `DL_DEST_W-1:0] rdc_dest,
    output wire [`DL_DEST_INDEX_W-1:0] rdc_dest_index,
    output wire [       `DL_JOB_W-1:0] rdc_job,
    output wire [      `DL_CELL_W-1:0] rdc_cell,
    output wire                        rdc_urgent,
    output wire [      `DL_ADDR_W-1:0] rdc_win_base,
    output wire [      `DL_ADDR_W-1:0] rdc_win_limit,

    // Kill requests and the broadcast
    input  wire [`DL_NJOBS-1:0] kill_req,
    output reg  [`DL_NJOBS-1:0] kill_ack,
    output wire                 kill_valid,
    output wire [`DL_JOB_W-1:0] kill_job,

    // Completion requests of the cells
    input  wire [                 `DL_NCELLS-1:0] cmp_req,
    input  wire [      `DL_NCELLS*`DL_JOB_W-1:0] cell_cmp_job,
    input  wire [   `DL_NCELLS*`DL_STATUS_W-1:0] cell_cmp_status,
    input  wire [     `DL_NCELLS*`DL_CODE_W-1:0] cell_cmp_code,
    input  wire [    `DL_NCELLS*`DL_FLAGS_W-1:0] cell_cmp_flags,
    input  wire [  `DL_NCELLS*`DL_REC_TAG_W-1:0] cell_cmp_tag,
    input  wire [ `DL_NCELLS*`DL_REC_SLOT_W-1:0] cell_cmp_slot,
    input  wire [ `DL_NCELLS*`DL_REC_WORD_W-1:0] cell_cmp_res,
    input  wire [ `DL_NCELLS*`DL_REC_WORD_W-1:0] cell_cmp_iters,
    input  wire [ `DL_NCELLS*`DL_REC_WORD_W-1:0] cell_cmp_degraded,
    input  wire [  `DL_NCELLS*`DL_COUNTER_W-1:0] cell_cmp_age,
    input  wire [ `DL_NCELLS*`DL_DEADLINE_W-1:0] cell_cmp_deadline,
    input  wire [     `DL_NCELLS*`DL_ADDR_W-1:0] cell_cmp_err_addr,
    output reg  [                 `DL_NCELLS-1:0] cmp_ack,
    output wire [                 `DL_NCELLS-1:0] cmp_missed,

    // Completions to dl_cmpl
    output wire                      cmp_valid,
    input  wire                      cmp_ready,
    output wire [     `DL_JOB_W-1:0] cmp_job,
    output wire [    `DL_CELL_W-1:0] cmp_cell,
    output wire [  `DL_STATUS_W-1:0] cmp_status,
    output wire [    `DL_CODE_W-1:0] cmp_code,
    output wire [   `DL_FLAGS_W-1:0] cmp_flags,
    output wire [ `DL_REC_TAG_W-1:0] cmp_tag,
    output wire [`DL_REC_SLOT_W-1:0] cmp_slot,
    output wire [`DL_REC_WORD_W-1:0] cmp_res,
    output wire [`DL_REC_WORD_W-1:0] cmp_iters,
    output wire [`DL_REC_WORD_W-1:0] cmp_degraded,
    output wire [ `DL_COUNTER_W-1:0] cmp_age,
    output wire [    `DL_ADDR_W-1:0] cmp_err_addr,

    // Ring errors of the cells and the report to dl_regs
    input  wire [             `DL_NCELLS-1:0] err_req,
    input  wire [`DL_NCELLS*`DL_CODE_W-1:0] cell_err_code,
    input  wire [`DL_NCELLS*`DL_ADDR_W-1:0] cell_err_addr,
    output reg  [             `DL_NCELLS-1:0] err_ack,
    output wire                              jobq_err_valid,
    output wire [             `DL_CELL_W-1:0] jobq_err_cell,
    output wire [             `DL_CODE_W-1:0] jobq_err_code,
    output wire [             `DL_ADDR_W-1:0] jobq_err_addr
);

  localparam NCELLS = `DL_NCELLS;
  localparam NJOBS = `DL_NJOBS;
  localparam AW = `DL_ADDR_W;
  localparam WORD_W = `DL_REC_WORD_W;
  localparam DEADLINE_W = `DL_DEADLINE_W;
  localparam FLAG_MISSED = 0;

  integer n;
  genvar c;

  // Per-cell views of the request buses
  wire [`DL_DEST_W-1:0] rq_dest[0:NCELLS-1];
  wire [AW-1:0] rq_addr[0:NCELLS-1];
  wire [`DL_BEATS_W-1:0] rq_beats[0:NCELLS-1];
  wire [`DL_JOB_W-1:0] rq_job[0:NCELLS-1];
  wire [`DL_JOB_W-1:0] c_cmp_job[0:NCELLS-1];
  wire [`DL_STATUS_W-1:0] c_cmp_status[0:NCELLS-1];
  wire [`DL_CODE_W-1:0] c_cmp_code[0:NCELLS-1];
  wire [`DL_FLAGS_W-1:0] c_cmp_flags[0:NCELLS-1];
  wire [`DL_REC_TAG_W-1:0] c_cmp_tag[0:NCELLS-1];
  wire [`DL_REC_SLOT_W-1:0] c_cmp_slot[0:NCELLS-1];
  wire [`DL_REC_WORD_W-1:0] c_cmp_res[0:NCELLS-1];
  wire [WORD_W-1:0] c_cmp_iters[0:NCELLS-1];
  wire [WORD_W-1:0] c_cmp_degraded[0:NCELLS-1];
  wire [`DL_COUNTER_W-1:0] c_cmp_age[0:NCELLS-1];
  wire [DEADLINE_W-1:0] c_cmp_deadline[0:NCELLS-1];
  wire [AW-1:0] c_cmp_err_addr[0:NCELLS-1];
  wire [`DL_CODE_W-1:0] c_err_code[0:NCELLS-1];
  wire [AW-1:0] c_err_addr[0:NCELLS-1];

  generate
    for (c = 0; c < NCELLS; c = c + 1) begin : g_view
      assign rq_dest[c] = cell_rq_dest[c*`DL_DEST_W+:`DL_DEST_W];
      assign rq_addr[c] = cell_rq_addr[c*AW+:AW];
      assign rq_beats[c] = cell_rq_beats[c*`DL_BEATS_W+:`DL_BEATS_W];
      assign rq_job[c] = cell_rq_job[c*`DL_JOB_W+:`DL_JOB_W];
      assign c_cmp_job[c] = cell_cmp_job[c*`DL_JOB_W+:`DL_JOB_W];
      assign c_cmp_status[c] = cell_cmp_status[c*`DL_STATUS_W+:`DL_STATUS_W];
      assign c_cmp_code[c] = cell_cmp_code[c*`DL_CODE_W+:`DL_CODE_W];
      assign c_cmp_flags[c] = cell_cmp_flags[c*`DL_FLAGS_W+:`DL_FLAGS_W];
      assign c_cmp_tag[c] = cell_cmp_tag[c*`DL_REC_TAG_W+:`DL_REC_TAG_W];
      assign c_cmp_slot[c] = cell_cmp_slot[c*`DL_REC_SLOT_W+:`DL_REC_SLOT_W];
      assign c_cmp_res[c] = cell_cmp_res[c*`DL_REC_WORD_W+:`DL_REC_WORD_W];
      assign c_cmp_iters[c] = cell_cmp_iters[c*WORD_W+:WORD_W];
      assign c_cmp_degraded[c] = cell_cmp_degraded[c*WORD_W+:WORD_W];
      assign c_cmp_age[c] = cell_cmp_age[c*`DL_COUNTER_W+:`DL_COUNTER_W];
      assign c_cmp_deadline[c] = cell_cmp_deadline[c*DEADLINE_W+:DEADLINE_W];
      assign c_cmp_err_addr[c] = cell_cmp_err_addr[c*AW+:AW];
      assign c_err_code[c] = cell_err_code[c*`DL_CODE_W+:`DL_CODE_W];
      assign c_err_addr[c] = cell_err_addr[c*AW+:AW];
    end
  endgenerate

  // Round-robin pick over the cells, requests at or after the pointer first
  function [`DL_CELL_W:0] pick;
    input [NCELLS-1:0] request;
    input [`DL_CELL_W-1:0] pointer;
    integer step;
    reg [`DL_CELL_W-1:0] index;
    begin
      pick = {1'b0, {`DL_CELL_W{1'b0}}};
      for (step = NCELLS - 1; step >= 0; step = step - 1) begin
        index = pointer + step[`DL_CELL_W-1:0];
        if (request[index]) begin
          pick = {1'b1, index};
        end
      end
    end
  endfunction

  // Read commands, urgent requests first, then round robin
  reg rdc_valid_reg;
  reg [AW-1:0] rdc_addr_reg;
  reg [`DL_BEATS_W-1:0] rdc_beats_reg;
  reg [`DL_DEST_W-1:0] rdc_dest_reg;
  reg [`DL_JOB_W-1:0] rdc_job_reg;
  reg [`DL_CELL_W-1:0] rdc_cell_reg;
  reg [AW-1:0] rdc_win_base_reg;
  reg [AW-1:0] rdc_win_limit_reg;
  reg rdc_entry_reg;
  reg rdc_urgent_reg;
  reg [`DL_CELL_W-1:0] read_pointer_reg;

  wire [`DL_CELL_W:0] read_pick_urgent = pick(rq_valid & rq_urgent, read_pointer_reg);
  wire [`DL_CELL_W:0] read_pick_any = pick(rq_valid, read_pointer_reg);
  wire [`DL_CELL_W:0] read_pick = read_pick_urgent[`DL_CELL_W] ? read_pick_urgent : read_pick_any;
  wire [`DL_CELL_W-1:0] read_cell = read_pick[`DL_CELL_W-1:0];
  wire read_load = read_pick[`DL_CELL_W] && (!rdc_valid_reg || rdc_ready);

  // rdc_ready gates the grants last, so that it reaches the cells through a
  // single gate
  wire [NCELLS-1:0] read_cell_hit = {{(NCELLS - 1) {1'b0}}, read_pick[`DL_CELL_W]} << read_cell;

  always @(*) begin
    rq_grant = read_cell_hit & {NCELLS{!rdc_valid_reg || rdc_ready}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdc_valid_reg <= 1'b0;
      rdc_addr_reg <= {AW{1'b0}};
      rdc_beats_reg <= {`DL_BEATS_W{1'b0}};
      rdc_dest_reg <= {`DL_DEST_W{1'b0}};
      rdc_job_reg <= {`DL_JOB_W{1'b0}};
      rdc_cell_reg <= {`DL_CELL_W{1'b0}};
      rdc_win_base_reg <= {AW{1'b0}};
      rdc_win_limit_reg <= {AW{1'b0}};
      rdc_entry_reg <= 1'b0;
      rdc_urgent_reg <= 1'b0;
      read_pointer_reg <= {`DL_CELL_W{1'b0}};
    end else begin
      if (read_load) begin
        rdc_valid_reg <= 1'b1;
        rdc_addr_reg <= rq_addr[read_cell];
        rdc_beats_reg <= rq_beats[read_cell];
        rdc_dest_reg <= rq_dest[read_cell];
        rdc_job_reg <= rq_job[read_cell];
        rdc_cell_reg <= read_cell;
        // The window of a busy cell is locked, and a read holds its job
        // and so its cell busy until its status returns.
        rdc_win_base_reg <= cell_win_base[read_cell*AW+:AW];
        rdc_win_limit_reg <= cell_win_limit[read_cell*AW+:AW];
        rdc_entry_reg <= (rq_dest[read_cell] == `DL_RD_HSTORE) && h_fill_entry[read_cell];
        rdc_urgent_reg <= rq_urgent[read_cell];
        read_pointer_reg <= read_cell + 1'b1;
      end else if (rdc_ready) begin
        rdc_valid_reg <= 1'b0;
      end
    end
  end

  assign rdc_valid = rdc_valid_reg;
  assign rdc_addr = rdc_addr_reg;
  assign rdc_beats = rdc_beats_reg;
  assign rdc_dest = rdc_dest_reg;
  assign rdc_dest_index = {rdc_entry_reg, rdc_cell_reg};
  assign rdc_job = rdc_job_reg;
  assign rdc_cell = rdc_cell_reg;
  assign rdc_urgent = rdc_urgent_reg;
  assign rdc_win_base = rdc_win_base_reg;
  assign rdc_win_limit = rdc_win_limit_reg;

  // Kill broadcast, one job per cycle
  reg kill_valid_reg;
  reg [`DL_JOB_W-1:0] kill_job_reg;
  reg kill_any;
  reg [`DL_JOB_W-1:0] kill_pick;

  always @(*) begin
    kill_any  = 1'b0;
    kill_pick = {`DL_JOB_W{1'b0}};
    for (n = NJOBS - 1; n >= 0; n = n - 1) begin
      if (kill_req[n]) begin
        kill_any  = 1'b1;
        kill_pick = n[`DL_JOB_W-1:0];
      end
    end
    kill_ack = {{(NJOBS - 1) {1'b0}}, kill_any} << kill_pick;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_reg <= 1'b0;
      kill_job_reg   <= {`DL_JOB_W{1'b0}};
    end else begin
      kill_valid_reg <= kill_any;
      if (kill_any) begin
        kill_job_reg <= kill_pick;
      end
    end
  end

  assign kill_valid = kill_valid_reg;
  assign kill_job   = kill_job_reg;

  // Completions, held in a register until dl_cmpl takes them
  // A record ages on here as it does at the cell's edge, and its deadline
  // still applies. When the age has reached the deadline and dl_cmpl does not
  // take the record, the record is flagged, the deadline is dropped, and the
  // cell counts the miss from cmp_missed.
  reg cmp_valid_reg;
  reg [`DL_JOB_W-1:0] cmp_job_reg;
  reg [`DL_CELL_W-1:0] cmp_cell_reg;
  reg [`DL_STATUS_W-1:0] cmp_status_reg;
  reg [`DL_CODE_W-1:0] cmp_code_reg;
  reg [`DL_FLAGS_W-1:0] cmp_flags_reg;
  reg [`DL_REC_TAG_W-1:0] cmp_tag_reg;
  reg [`DL_REC_SLOT_W-1:0] cmp_slot_reg;
  reg [`DL_REC_WORD_W-1:0] cmp_res_reg;
  reg [WORD_W-1:0] cmp_iters_reg;
  reg [WORD_W-1:0] cmp_degraded_reg;
  reg [`DL_COUNTER_W-1:0] cmp_age_reg;
  reg [DEADLINE_W-1:0] cmp_deadline_reg;
  reg [AW-1:0] cmp_err_addr_reg;
  reg [`DL_CELL_W-1:0] cmp_pointer_reg;
  reg [NCELLS-1:0] cmp_missed_reg;

  wire [`DL_CELL_W:0] cmp_pick = pick(cmp_req, cmp_pointer_reg);
  wire [`DL_CELL_W-1:0] cmp_pick_cell = cmp_pick[`DL_CELL_W-1:0];
  wire cmp_load = cmp_pick[`DL_CELL_W] && (!cmp_valid_reg || cmp_ready);
  wire cmp_miss_now = cmp_valid_reg && !cmp_ready && cmp_deadline_reg != {DEADLINE_W{1'b0}} &&
      cmp_age_reg >= cmp_deadline_reg;

  always @(*) begin
    cmp_ack = {{(NCELLS - 1) {1'b0}}, cmp_load} << cmp_pick_cell;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_reg <= 1'b0;
      cmp_job_reg <= {`DL_JOB_W{1'b0}};
      cmp_cell_reg <= {`DL_CELL_W{1'b0}};
      cmp_status_reg <= {`DL_STATUS_W{1'b0}};
      cmp_code_reg <= {`DL_CODE_W{1'b0}};
      cmp_flags_reg <= {`DL_FLAGS_W{1'b0}};
      cmp_tag_reg <= {`DL_REC_TAG_W{1'b0}};
      cmp_slot_reg <= {`DL_REC_SLOT_W{1'b0}};
      cmp_res_reg <= {`DL_REC_WORD_W{1'b0}};
      cmp_iters_reg <= {WORD_W{1'b0}};
      cmp_degraded_reg <= {WORD_W{1'b0}};
      cmp_age_reg <= {`DL_COUNTER_W{1'b0}};
      cmp_deadline_reg <= {DEADLINE_W{1'b0}};
      cmp_err_addr_reg <= {AW{1'b0}};
      cmp_pointer_reg <= {`DL_CELL_W{1'b0}};
      cmp_missed_reg <= {NCELLS{1'b0}};
    end else begin
      cmp_missed_reg <= {{(NCELLS - 1) {1'b0}}, cmp_miss_now} << cmp_cell_reg;

      if (cmp_load) begin
        cmp_valid_reg <= 1'b1;
        cmp_job_reg <= c_cmp_job[cmp_pick_cell];
        cmp_cell_reg <= cmp_pick_cell;
        cmp_status_reg <= c_cmp_status[cmp_pick_cell];
        cmp_code_reg <= c_cmp_code[cmp_pick_cell];
        cmp_flags_reg <= c_cmp_flags[cmp_pick_cell];
        cmp_tag_reg <= c_cmp_tag[cmp_pick_cell];
        cmp_slot_reg <= c_cmp_slot[cmp_pick_cell];
        cmp_res_reg <= c_cmp_res[cmp_pick_cell];
        cmp_iters_reg <= c_cmp_iters[cmp_pick_cell];
        cmp_degraded_reg <= c_cmp_degraded[cmp_pick_cell];
        cmp_age_reg <= c_cmp_age[cmp_pick_cell];
        cmp_deadline_reg <= c_cmp_deadline[cmp_pick_cell];
        cmp_err_addr_reg <= c_cmp_err_addr[cmp_pick_cell];
        cmp_pointer_reg <= cmp_pick_cell + 1'b1;
      end else if (cmp_ready) begin
        cmp_valid_reg <= 1'b0;
      end else if (cmp_valid_reg) begin
        if (cmp_age_reg != {`DL_COUNTER_W{1'b1}}) begin
          cmp_age_reg <= cmp_age_reg + 1'b1;
        end
        if (cmp_miss_now) begin
          cmp_flags_reg[FLAG_MISSED] <= 1'b1;
          cmp_deadline_reg <= {DEADLINE_W{1'b0}};
        end
      end
    end
  end

  assign cmp_valid = cmp_valid_reg;
  assign cmp_job = cmp_job_reg;
  assign cmp_cell = cmp_cell_reg;
  assign cmp_status = cmp_status_reg;
  assign cmp_code = cmp_code_reg;
  assign cmp_flags = cmp_flags_reg;
  assign cmp_tag = cmp_tag_reg;
  assign cmp_slot = cmp_slot_reg;
  assign cmp_res = cmp_res_reg;
  assign cmp_iters = cmp_iters_reg;
  assign cmp_degraded = cmp_degraded_reg;
  assign cmp_age = cmp_age_reg;
  assign cmp_err_addr = cmp_err_addr_reg;
  assign cmp_missed = cmp_missed_reg;

  // Ring errors to dl_regs, one per cycle
  reg err_valid_reg;
  reg [`DL_CELL_W-1:0] err_cell_reg;
  reg [`DL_CODE_W-1:0] err_code_reg;
  reg [AW-1:0] err_addr_reg;
  wire [`DL_CELL_W:0] err_pick = pick(err_req, {`DL_CELL_W{1'b0}});
  wire [`DL_CELL_W-1:0] err_pick_cell = err_pick[`DL_CELL_W-1:0];

  always @(*) begin
    err_ack = {{(NCELLS - 1) {1'b0}}, err_pick[`DL_CELL_W]} << err_pick_cell;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_cell_reg  <= {`DL_CELL_W{1'b0}};
      err_code_reg  <= {`DL_CODE_W{1'b0}};
      err_addr_reg  <= {AW{1'b0}};
    end else begin
      err_valid_reg <= err_pick[`DL_CELL_W];
      err_cell_reg  <= err_pick_cell;
      err_code_reg  <= c_err_code[err_pick_cell];
      err_addr_reg  <= c_err_addr[err_pick_cell];
    end
  end

  assign jobq_err_valid = err_valid_reg;
  assign jobq_err_cell  = err_cell_reg;
  assign jobq_err_code  = err_code_reg;
  assign jobq_err_addr  = err_addr_reg;

endmodule
