// One job slot of a cell: job state, completion record, kills and deadline
//
// A slot holds one job from its descriptor fetch until its completion has
// been issued. We collect the job's status, tag, results, search counts and
// age here, turn read and write errors, aborts and deadline overruns into
// kills, and count the turns and IQ reads still out so the job drains cleanly.
// The search counts start from zero with every descriptor, so they leave with
// the record and nothing of a dropped job reaches the next one.

`include "dl_defs.vh"

module dl_jobq_slot #(
    parameter STATE_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [`DL_CELL_W-1:0] cell_index,
    input wire                  slot_index,

    input wire [`DL_COUNTER_W-1:0] now,
    input wire [`DL_COUNTER_W-1:0] doorbell_time,

    // Cell context
    input wire                      abort_on_deadline,
    input wire                      abort_start,
    input wire [`DL_DEADLINE_W-1:0] deadline_default,

    // Fetch
    input wire                      start,
    input wire                      start_urgent,
    input wire [    `DL_ADDR_W-1:0] start_addr,
    input wire [ `DL_REC_TAG_W-1:0] desc_tag,
    input wire [`DL_REC_SLOT_W-1:0] desc_slot,
    input wire [`DL_DEADLINE_W-1:0] desc_deadline,
    input wire                      abort_now,

    // Read status
    input wire                  rds_valid,
    input wire [ `DL_JOB_W-1:0] rds_job,
    input wire [`DL_DEST_W-1:0] rds_dest,
    input wire                  rds_error,
    input wire [`DL_ADDR_W-1:0] rds_err_addr,
    input wire                  rds_err_window,

    // Validation
    input wire                    chk_done,
    input wire [`DL_STATUS_W-1:0] chk_status,
    input wire                    chk_ok,
    input wire [  `DL_CODE_W-1:0] chk_code,
    input wire [  `DL_ADDR_W-1:0] chk_err_addr,

    // Admission and drain
    input wire admit_end,
    input wire turn_taken,
    input wire tile_taken,
    input wire job_held,
    input wire h_reading,
    input wire noise_reading,

    input wire                      turn_done_valid,
    input wire [     `DL_JOB_W-1:0] turn_done_job,
    input wire                      turn_done_error,
    input wire [    `DL_ADDR_W-1:0] turn_done_err_addr,
    input wire                      turn_done_err_window,
    input wire [`DL_TURN_RES_W-1:0] turn_done_res,

    input wire                 chan_singular_valid,
    input wire [`DL_JOB_W-1:0] chan_singular_job,

    // REs leaving the search
    input wire                   racc_valid,
    input wire [  `DL_JOB_W-1:0] racc_job,
    input wire [`DL_ITERS_W-1:0] racc_iters,
    input wire                   racc_degraded,

    // Kill and completion
    input wire kill_ack,
    input wire completion_taken,
    input wire miss_block,
    input wire retire_valid,
    input wire retire_failed,

    output wire [   STATE_W-1:0] state,
    output wire                  killed,
    output reg                   kill_now,
    output wire                  kill_pending,
    output wire                  no_completion,
    output wire                  urgent,
    output reg                   miss_now,
    output wire                  drop,
    output wire [`DL_ADDR_W-1:0] desc_addr,

    // Completion record
    output wire                      rec_missed,
    output wire                      rec_singular,
    output wire [  `DL_STATUS_W-1:0] rec_status,
    output wire [    `DL_CODE_W-1:0] rec_code,
    output wire [    `DL_ADDR_W-1:0] rec_err_addr,
    output wire [ `DL_REC_TAG_W-1:0] rec_tag,
    output wire [`DL_REC_SLOT_W-1:0] rec_slot,
    output wire [`DL_REC_WORD_W-1:0] rec_res,
    output wire [`DL_REC_WORD_W-1:0] rec_iters,
    output wire [`DL_REC_WORD_W-1:0] rec_degraded,
    output wire [ `DL_COUNTER_W-1:0] rec_age,
    output wire [`DL_DEADLINE_W-1:0] rec_deadline
);

  // Job states
  localparam [STATE_W-1:0] JOB_FREE = 0;
  localparam [STATE_W-1:0] JOB_FETCH = 1;
  localparam [STATE_W-1:0] JOB_CHECK = 2;
  localparam [STATE_W-1:0] JOB_ADMIT = 3;
  localparam [STATE_W-1:0] JOB_DRAIN = 4;
  localparam [STATE_W-1:0] JOB_DONE = 5;

  // Outstanding turns and IQ reads
  localparam TURNS_OUT_W = 5;
  localparam IQ_OUT_W = 6;

  // Completion codes
  localparam [`DL_CODE_W-1:0] CODE_IQ = `DL_ERR_READ_IQ;
  localparam [`DL_CODE_W-1:0] CODE_H = `DL_ERR_READ_H;
  localparam [`DL_CODE_W-1:0] CODE_NOISE = `DL_ERR_READ_NOISE;
  localparam [`DL_CODE_W-1:0] CODE_WRITE = `DL_ERR_WRITE;
  localparam [`DL_CODE_W-1:0] CODE_WINDOW = `DL_ERR_WIN_BURST;
  localparam [`DL_CODE_W-1:0] CODE_ABORT_READ = `DL_ERR_ABORT_READ;
  localparam [`DL_CODE_W-1:0] CODE_ABORT_UNREAD = `DL_ERR_ABORT_UNREAD;
  localparam [`DL_CODE_W-1:0] CODE_DEADLINE = `DL_ERR_DEADLINE;

  reg [STATE_W-1:0] state_reg;
  reg killed_reg;
  reg kill_pending_reg;
  reg no_completion_reg;
  reg urgent_reg;
  reg missed_reg;
  reg singular_reg;
  reg validated_reg;
  reg [`DL_STATUS_W-1:0] status_reg;
  reg [`DL_CODE_W-1:0] code_reg;
  reg [`DL_ADDR_W-1:0] job_err_addr_reg;
  reg [`DL_ADDR_W-1:0] desc_addr_reg;
  reg [`DL_REC_TAG_W-1:0] tag_reg;
  reg [`DL_REC_SLOT_W-1:0] slot_reg;
  reg [`DL_REC_WORD_W-1:0] res_reg;
  reg res_pending_reg;
  reg [`DL_REC_WORD_W-1:0] iters_reg;
  reg [`DL_REC_WORD_W-1:0] degraded_reg;
  reg [`DL_COUNTER_W-1:0] age_reg;
  reg [`DL_DEADLINE_W-1:0] deadline_reg;
  reg [TURNS_OUT_W-1:0] turns_out_reg;
  reg [IQ_OUT_W-1:0] iq_out_reg;

  reg [`DL_STATUS_W-1:0] kill_status;
  reg [`DL_CODE_W-1:0] kill_code;
  reg [`DL_ADDR_W-1:0] kill_addr;

  wire [`DL_JOB_W-1:0] job = {cell_index, slot_index};

  // Events of this job
  wire rds_mine = rds_valid && rds_job == job;
  wire rds_desc = rds_mine && rds_dest == `DL_RD_DESC;
  wire rds_iq = rds_mine && rds_dest == `DL_RD_IQ;
  wire rds_data_error = rds_mine && rds_error &&
      (rds_dest == `DL_RD_IQ || rds_dest == `DL_RD_HSTORE || rds_dest == `DL_RD_NOISE);
  wire done_mine = turn_done_valid && turn_done_job == job;
  wire racc_mine = racc_valid && racc_job == job;
  wire chk_mine = chk_done && state_reg == JOB_CHECK;
  wire check_pass = chk_mine && chk_ok && !killed_reg;

  // Deadlines only run for jobs that passed validation, from the cycle they pass
  wire deadline_live = validated_reg || check_pass;
  wire deadline_due = deadline_live && deadline_reg != {`DL_DEADLINE_W{1'b0}} && !missed_reg &&
      age_reg >= deadline_reg;

  wire drain_done = state_reg == JOB_DRAIN && turns_out_reg == {TURNS_OUT_W{1'b0}} &&
      iq_out_reg == {IQ_OUT_W{1'b0}} && !kill_pending_reg && !job_held && !h_reading && !noise_reading;

  assign drop = state_reg == JOB_DONE && no_completion_reg;

  // Kill requests
  always @(*) begin
    kill_now = 1'b0;
    kill_status = `DL_ST_ABORTED;
    kill_code = CODE_ABORT_READ;
    kill_addr = desc_addr_reg;

    // Lower status wins within a cycle, so test from the highest down. A
    // failed completion write kills too, but those records are never written.
    if (retire_valid && retire_failed) begin
      kill_now = 1'b1;
    end
    if (deadline_due && abort_on_deadline) begin
      kill_now = 1'b1;
      kill_status = `DL_ST_DEADLINE_KILL;
      kill_code = CODE_DEADLINE;
      kill_addr = desc_addr_reg;
    end
    if (abort_start) begin
      kill_now = 1'b1;
      kill_status = `DL_ST_ABORTED;
      kill_code = CODE_ABORT_READ;
      kill_addr = desc_addr_reg;
    end
    if (rds_data_error && rds_err_window) begin
      kill_now = 1'b1;
      kill_status = `DL_ST_WINDOW_ERR;
      kill_code = CODE_WINDOW;
      kill_addr = rds_err_addr;
    end
    if (done_mine && turn_done_error) begin
      kill_now = 1'b1;
      kill_status = turn_done_err_window ? `DL_ST_WINDOW_ERR : `DL_ST_WRITE_ERR;
      kill_code = turn_done_err_window ? CODE_WINDOW : CODE_WRITE;
      kill_addr = turn_done_err_addr;
    end
    if (rds_data_error && !rds_err_window) begin
      kill_now = 1'b1;
      kill_status = `DL_ST_READ_ERR;
      kill_code = (rds_dest == `DL_RD_IQ) ? CODE_IQ : (rds_dest == `DL_RD_HSTORE) ? CODE_H : CODE_NOISE;
      kill_addr = rds_err_addr;
    end

    // Only running jobs are killed
    if (!(state_reg == JOB_CHECK || state_reg == JOB_ADMIT || state_reg == JOB_DRAIN) || killed_reg) begin
      kill_now = 1'b0;
    end
  end

  // Deadline miss, counted once per job
  always @(*) begin
    miss_now = deadline_due && state_reg != JOB_FREE && !completion_taken && !miss_block;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= JOB_FREE;
      killed_reg <= 1'b0;
      kill_pending_reg <= 1'b0;
      no_completion_reg <= 1'b0;
      urgent_reg <= 1'b0;
      missed_reg <= 1'b0;
      singular_reg <= 1'b0;
      validated_reg <= 1'b0;
      status_reg <= {`DL_STATUS_W{1'b0}};
      code_reg <= {`DL_CODE_W{1'b0}};
      job_err_addr_reg <= {`DL_ADDR_W{1'b0}};
      desc_addr_reg <= {`DL_ADDR_W{1'b0}};
      tag_reg <= {`DL_REC_TAG_W{1'b0}};
      slot_reg <= {`DL_REC_SLOT_W{1'b0}};
      res_reg <= {`DL_REC_WORD_W{1'b0}};
      res_pending_reg <= 1'b0;
      iters_reg <= {`DL_REC_WORD_W{1'b0}};
      degraded_reg <= {`DL_REC_WORD_W{1'b0}};
      age_reg <= {`DL_COUNTER_W{1'b0}};
      deadline_reg <= {`DL_DEADLINE_W{1'b0}};
      turns_out_reg <= {TURNS_OUT_W{1'b0}};
      iq_out_reg <= {IQ_OUT_W{1'b0}};
    end else begin
      // Age runs from the doorbell and saturates
      if (age_reg != {`DL_COUNTER_W{1'b1}}) begin
        age_reg <= age_reg + 1'b1;
      end

      if (miss_now) begin
        missed_reg <= 1'b1;
      end

      if (chan_singular_valid && chan_singular_job == job &&
          (state_reg == JOB_ADMIT || state_reg == JOB_DRAIN)) begin
        singular_reg <= 1'b1;
      end

      // Kill requests
      if (kill_now) begin
        killed_reg <= 1'b1;
        status_reg <= kill_status;
        code_reg <= kill_code;
        job_err_addr_reg <= kill_addr;
        if (state_reg != JOB_CHECK) begin
          kill_pending_reg <= 1'b1;
        end
      end
      if (kill_ack) begin
        kill_pending_reg <= 1'b0;
      end

      // Turn and tile accounting
      turns_out_reg <= turns_out_reg + {{(TURNS_OUT_W - 1) {1'b0}}, turn_taken} -
          {{(TURNS_OUT_W - 1) {1'b0}}, done_mine};
      iq_out_reg <= iq_out_reg + {{(IQ_OUT_W - 1) {1'b0}}, tile_taken} - {{(IQ_OUT_W - 1) {1'b0}}, rds_iq};

      // The cell registers the result, so it is added a cycle after its
      // turn_done_valid. The slot reaches JOB_DONE no sooner than that.
      res_pending_reg <= done_mine;
      if (res_pending_reg) begin
        res_reg <= res_reg + {{(`DL_REC_WORD_W - `DL_TURN_RES_W) {1'b0}}, turn_done_res};
      end

      // Iterations and degraded REs of the job's own REs
      if (racc_mine) begin
        iters_reg <= iters_reg + {{(`DL_REC_WORD_W - `DL_ITERS_W) {1'b0}}, racc_iters};
        degraded_reg <= degraded_reg + {{(`DL_REC_WORD_W - 1) {1'b0}}, racc_degraded};
      end

      case (state_reg)
        // The record fields of a free slot are read by nobody, so they take
        // their start values in every free cycle. The start itself, which the
        // reservation decides late in the cycle, then sets only the state,
        // the flags that a free slot still shows and the drain counts.
        JOB_FREE: begin
          status_reg <= `DL_ST_OK;
          code_reg <= {`DL_CODE_W{1'b0}};
          job_err_addr_reg <= {`DL_ADDR_W{1'b0}};
          desc_addr_reg <= start_addr;
          tag_reg <= {`DL_REC_TAG_W{1'b0}};
          slot_reg <= {`DL_REC_SLOT_W{1'b0}};
          res_reg <= {`DL_REC_WORD_W{1'b0}};
          iters_reg <= {`DL_REC_WORD_W{1'b0}};
          degraded_reg <= {`DL_REC_WORD_W{1'b0}};
          age_reg <= now - doorbell_time;
          deadline_reg <= deadline_default;
          if (start) begin
            state_reg <= JOB_FETCH;
            killed_reg <= 1'b0;
            kill_pending_reg <= 1'b0;
            no_completion_reg <= 1'b0;
            urgent_reg <= start_urgent;
            missed_reg <= 1'b0;
            singular_reg <= 1'b0;
            validated_reg <= 1'b0;
            turns_out_reg <= {TURNS_OUT_W{1'b0}};
            iq_out_reg <= {IQ_OUT_W{1'b0}};
          end
        end

        JOB_FETCH: begin
          if (rds_desc) begin
            if (rds_error && !abort_now) begin
              state_reg <= JOB_FREE;
            end else if (rds_error || abort_now || no_completion_reg) begin
              state_reg <= JOB_DONE;
              status_reg <= `DL_ST_ABORTED;
              code_reg <= rds_error ? CODE_ABORT_UNREAD : CODE_ABORT_READ;
              job_err_addr_reg <= desc_addr_reg;
              if (!rds_error) begin
                tag_reg  <= desc_tag;
                slot_reg <= desc_slot;
              end
            end else begin
              state_reg <= JOB_CHECK;
              tag_reg   <= desc_tag;
              slot_reg  <= desc_slot;
              if (desc_deadline != {`DL_DEADLINE_W{1'b0}}) begin
                deadline_reg <= desc_deadline;
              end
            end
          end
        end

        JOB_CHECK: begin
          if (kill_now || killed_reg) begin
            state_reg <= JOB_DONE;
          end else if (chk_mine) begin
            if (!chk_ok) begin
              state_reg <= JOB_DONE;
              status_reg <= chk_status;
              code_reg <= chk_code;
              job_err_addr_reg <= (chk_status == `DL_ST_DESC_ERR) ? desc_addr_reg : chk_err_addr;
            end else begin
              state_reg <= JOB_ADMIT;
              validated_reg <= 1'b1;
            end
          end
        end

        JOB_ADMIT: begin
          if (kill_now || killed_reg) begin
            state_reg <= JOB_DRAIN;
          end else if (admit_end) begin
            state_reg <= JOB_DRAIN;
          end
        end

        JOB_DRAIN: begin
          if (drain_done) begin
            state_reg <= JOB_DONE;
          end
        end

        JOB_DONE: begin
          if (completion_taken || drop) begin
            state_reg <= JOB_FREE;
          end
        end

        default: state_reg <= JOB_FREE;
      endcase

      // A failed completion write drops every record still owed by the cell
      if (retire_valid && retire_failed && state_reg != JOB_FREE) begin
        no_completion_reg <= 1'b1;
      end
    end
  end

  assign state = state_reg;
  assign killed = killed_reg;
  assign kill_pending = kill_pending_reg;
  assign no_completion = no_completion_reg;
  assign urgent = urgent_reg;
  assign desc_addr = desc_addr_reg;

  assign rec_missed = missed_reg;
  assign rec_singular = singular_reg;
  assign rec_status = status_reg;
  assign rec_code = code_reg;
  assign rec_err_addr = job_err_addr_reg;
  assign rec_tag = tag_reg;
  assign rec_slot = slot_reg;
  assign rec_res = res_reg;
  assign rec_iters = iters_reg;
  assign rec_degraded = degraded_reg;
  assign rec_age = age_reg;
  assign rec_deadline = (validated_reg && !missed_reg) ? deadline_reg : {`DL_DEADLINE_W{1'b0}};

endmodule
