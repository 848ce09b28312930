// Descriptor ring of one cell: consumer index, completion reservations,
// aborts, ring errors and doorbell records
//
// The consumer index steps on every descriptor read that returns, and on
// every unread descriptor an abort completes. Each fetch reserves a
// completion entry until its record retires. The oldest of four doorbell
// records that lies beyond the consumer index gives the doorbell time of the
// next fetch.

`include "dl_defs.vh"

module dl_jobq_ring (
    input wire clk,
    input wire rst_n,

    input wire [`DL_COUNTER_W-1:0] now,

    // Cell context
    input wire                      abort_start,
    input wire                      doorbell,
    input wire                      dring_clear,
    input wire                      halted,
    input wire [`DL_RING_IDX_W-1:0] dring_size,
    input wire [`DL_RING_IDX_W-1:0] dring_prod,
    input wire [`DL_RING_IDX_W-1:0] cring_size,
    input wire [`DL_RING_IDX_W-1:0] cring_cons,
    input wire [`DL_RING_IDX_W-1:0] cring_prod,

    // Job slot events
    input wire                  cell_idle,
    input wire                  grant_fetch,
    input wire                  desc_status,
    input wire                  desc_error,
    input wire                  desc_err_window,
    input wire [`DL_ADDR_W-1:0] desc_err_addr,
    input wire                  unread_taken,
    input wire                  retire_valid,
    input wire                  retire_failed,
    input wire                  retire_drop,

    output wire [`DL_RING_IDX_W-1:0] cons_index,
    output wire [`DL_RING_IDX_W-1:0] reserved_count,
    output wire                      can_reserve,
    output wire [`DL_RING_IDX_W-1:0] posted,
    output wire posted_any,
    output wire                      reading,
    output wire                      abort_active,
    output wire [`DL_RING_IDX_W-1:0] abort_index,
    output wire                      abort_now,
    output wire                      fetch_stop,
    output wire [ `DL_COUNTER_W-1:0] doorbell_time,

    // Ring error report
    output wire                  err_req,
    output wire [`DL_CODE_W-1:0] err_code,
    output wire [`DL_ADDR_W-1:0] err_addr,
    input  wire                  err_ack
);

  localparam IW = `DL_RING_IDX_W;
  localparam NRECORDS = 4;
  localparam RECORD_COUNT_W = 3;
  localparam RECORD_INDEX_W = 2;
  localparam [RECORD_COUNT_W-1:0] RECORDS_FULL = NRECORDS;
  localparam [RECORD_COUNT_W-1:0] ONE_RECORD = 1;

  localparam [`DL_CODE_W-1:0] ERR_DESC_READ = `DL_RERR_DESC_READ;
  localparam [`DL_CODE_W-1:0] ERR_DESC_WINDOW = `DL_RERR_DESC_WINDOW;

  integer i;

  wire [IW-1:0] one_idx = {{(IW - 1) {1'b0}}, 1'b1};
  wire [IW-1:0] dring_mask = dring_size | (dring_size - one_idx);

  // Ring state
  reg [IW-1:0] cons_reg;
  reg [IW-1:0] reserved_reg;
  reg aborting_reg;
  reg [IW-1:0] abort_index_reg;
  reg abort_err_reg;
  reg [`DL_CODE_W-1:0] abort_err_code_reg;
  reg [`DL_ADDR_W-1:0] abort_err_addr_reg;
  reg err_req_reg;
  reg [`DL_CODE_W-1:0] err_code_reg;
  reg [`DL_ADDR_W-1:0] err_addr_reg;
  reg fetch_stop_reg;
  reg reading_reg;
  reg [IW-1:0] cring_prod_reg;
  reg [IW-1:0] cring_size_reg;
  reg [IW-1:0] cring_mask_reg;

  // Doorbell records
  reg [IW-1:0] record_index_reg[0:NRECORDS-1];
  reg [`DL_COUNTER_W-1:0] record_time_reg[0:NRECORDS-1];
  reg [RECORD_COUNT_W-1:0] record_count_reg;

  assign posted = (dring_prod - cons_reg) & dring_mask;
  assign posted_any = ((dring_prod ^ cons_reg) & dring_mask) != {IW{1'b0}};

  // Completion ring occupancy
  // CRING_PROD and the retire pulse move together, so the pulse counts at
  // once. Ring sizes are powers of two, so the count modulo twice the size is
  // below the size exactly when the size bit of the count is clear.
  //
  // CRING_CONS must be seen in the cycle it changes, and it reaches us late,
  // so we subtract it from each count the ring can hold this cycle and pick
  // the result last. CRING_PROD stays where it was, steps by one with a good
  // retire, or is cleared with the ring, and the counts of the three cases
  // come from its copy of the cycle before. The size is a copy as well. It
  // changes only with a cleared ring and nothing reserved, where every count
  // is 0.
  wire [IW-1:0] held_kept = cring_prod_reg + reserved_reg;
  wire [IW-1:0] held_less = held_kept - one_idx;
  wire [IW-1:0] held_more = held_kept + one_idx;
  wire [IW-1:0] reserved_less = reserved_reg - one_idx;
  wire room_kept = ((held_kept - cring_cons) & cring_size_reg) == {IW{1'b0}};
  wire room_less = ((held_less - cring_cons) & cring_size_reg) == {IW{1'b0}};
  wire room_more = ((held_more - cring_cons) & cring_size_reg) == {IW{1'b0}};
  wire room_cleared = ((reserved_reg - cring_cons) & cring_size_reg) == {IW{1'b0}};
  wire room_cleared_less = ((reserved_less - cring_cons) & cring_size_reg) == {IW{1'b0}};
  wire prod_kept = ((cring_prod ^ cring_prod_reg) & cring_mask_reg) == {IW{1'b0}};
  wire prod_stepped = ((cring_prod ^ (cring_prod_reg + one_idx)) & cring_mask_reg) == {IW{1'b0}};

  assign can_reserve = prod_kept ? (retire_valid ? room_less : room_kept) :
      prod_stepped ? (retire_valid ? room_kept : room_more) :
      (retire_valid ? room_cleared_less : room_cleared);

  // Record pop and abort end
  // A record lies beyond the producer index when DRING_PROD lies in the
  // window from the consumer index up to the record. We test that window on
  // the live index, because its distance from the consumer index would put a
  // second carry chain behind the port.
  wire [IW-1:0] record_ahead = (record_index_reg[0] - cons_reg) & dring_mask;
  wire [IW-1:0] dring_prod_masked = dring_prod & dring_mask;
  wire window_wraps = record_index_reg[0] < cons_reg;
  wire prod_from_cons = dring_prod_masked >= cons_reg;
  wire prod_below_record = dring_prod_masked < record_index_reg[0];
  wire prod_before_record = window_wraps ? (prod_from_cons || prod_below_record) :
      (prod_from_cons && prod_below_record);
  wire pop_record = record_count_reg != {RECORD_COUNT_W{1'b0}} &&
      (record_ahead == {IW{1'b0}} || prod_before_record);
  assign abort_now = aborting_reg || abort_start;
  wire cons_step_fetch = desc_status && (!desc_error || abort_now);
  wire fetch_error_now = desc_status && desc_error && !abort_now;
  wire abort_fail = retire_valid && retire_failed && aborting_reg;
  wire abort_end = aborting_reg && cell_idle && cons_reg == abort_index_reg &&
      reserved_reg == {IW{1'b0}};
  // A reservation is decided late in the cycle, so it picks between two sums
  wire [IW-1:0] reserved_kept = reserved_reg - {{(IW - 1) {1'b0}}, retire_valid} -
      {{(IW - 1) {1'b0}}, fetch_error_now} - {{(IW - 1) {1'b0}}, retire_drop};
  wire [RECORD_COUNT_W-1:0] record_count_popped = record_count_reg -
      {{(RECORD_COUNT_W - 1) {1'b0}}, pop_record};

  always @(posedge clk) begin
    if (!rst_n) begin
      cons_reg <= {IW{1'b0}};
      reserved_reg <= {IW{1'b0}};
      aborting_reg <= 1'b0;
      abort_index_reg <= {IW{1'b0}};
      abort_err_reg <= 1'b0;
      abort_err_code_reg <= {`DL_CODE_W{1'b0}};
      abort_err_addr_reg <= {`DL_ADDR_W{1'b0}};
      err_req_reg <= 1'b0;
      fetch_stop_reg <= 1'b0;
      reading_reg <= 1'b0;
      cring_prod_reg <= {IW{1'b0}};
      cring_size_reg <= {IW{1'b0}};
      cring_mask_reg <= {IW{1'b0}};
      err_code_reg <= {`DL_CODE_W{1'b0}};
      err_addr_reg <= {`DL_ADDR_W{1'b0}};
      record_count_reg <= {RECORD_COUNT_W{1'b0}};
      for (i = 0; i < NRECORDS; i = i + 1) begin
        record_index_reg[i] <= {IW{1'b0}};
        record_time_reg[i]  <= {`DL_COUNTER_W{1'b0}};
      end
    end else begin
      // Consumer index
      if (dring_clear) begin
        cons_reg <= {IW{1'b0}};
      end else if (abort_fail) begin
        cons_reg <= abort_index_reg;
      end else if (cons_step_fetch || unread_taken) begin
        cons_reg <= (cons_reg + one_idx) & dring_mask;
      end

      // Descriptor read open, from its grant until its status steps the index
      if (grant_fetch) begin
        reading_reg <= 1'b1;
      end else if (desc_status) begin
        reading_reg <= 1'b0;
      end

      // Reserved completion entries
      reserved_reg   <= (grant_fetch || unread_taken) ? reserved_kept + one_idx : reserved_kept;
      cring_prod_reg <= cring_prod;
      cring_size_reg <= cring_size;
      cring_mask_reg <= cring_size | (cring_size - one_idx);

      // Abort
      if (abort_start) begin
        aborting_reg <= 1'b1;
        abort_index_reg <= dring_prod;
      end else if (abort_fail || abort_end) begin
        aborting_reg <= 1'b0;
      end

      if (desc_status && desc_error && abort_now) begin
        abort_err_reg <= 1'b1;
        abort_err_code_reg <= desc_err_window ? ERR_DESC_WINDOW : ERR_DESC_READ;
        abort_err_addr_reg <= desc_err_addr;
      end else if (abort_end || abort_fail) begin
        abort_err_reg <= 1'b0;
      end

      // Hold fetches from a ring error until dl_regs shows the halt
      if (fetch_error_now || ((abort_end || abort_fail) && abort_err_reg)) begin
        fetch_stop_reg <= 1'b1;
      end else if (halted) begin
        fetch_stop_reg <= 1'b0;
      end

      // Ring error report
      if (err_ack) begin
        err_req_reg <= 1'b0;
      end
      if (fetch_error_now) begin
        err_req_reg  <= 1'b1;
        err_code_reg <= desc_err_window ? ERR_DESC_WINDOW : ERR_DESC_READ;
        err_addr_reg <= desc_err_addr;
      end else if ((abort_end || abort_fail) && abort_err_reg) begin
        err_req_reg  <= 1'b1;
        err_code_reg <= abort_err_code_reg;
        err_addr_reg <= abort_err_addr_reg;
      end

      // Doorbell records, where a fifth doorbell raises the newest index
      if (dring_clear) begin
        record_count_reg <= {RECORD_COUNT_W{1'b0}};
      end else begin
        if (pop_record) begin
          for (i = 0; i < NRECORDS - 1; i = i + 1) begin
            record_index_reg[i] <= record_index_reg[i+1];
            record_time_reg[i]  <= record_time_reg[i+1];
          end
        end
        if (doorbell) begin
          if (record_count_popped == RECORDS_FULL) begin
            record_index_reg[NRECORDS-1] <= dring_prod;
          end else begin
            record_index_reg[record_count_popped[RECORD_INDEX_W-1:0]] <= dring_prod;
            record_time_reg[record_count_popped[RECORD_INDEX_W-1:0]]  <= now;
          end
        end
        record_count_reg <= record_count_popped +
            {{(RECORD_COUNT_W - 1) {1'b0}}, doorbell && record_count_popped != RECORDS_FULL};
      end
    end
  end

  // Doorbell time of the descriptor at the consumer index
  // The head record is dropped at the edge after the consumer index reaches
  // it, so in that cycle the next record already covers the descriptor. Both
  // indices stay inside the ring mask, which makes a plain compare enough.
  wire head_live = record_count_reg != {RECORD_COUNT_W{1'b0}} && record_index_reg[0] != cons_reg;
  wire next_live = record_count_reg > ONE_RECORD;

  assign doorbell_time = head_live ? record_time_reg[0] : next_live ? record_time_reg[1] : now;

  assign cons_index = cons_reg;
  assign reserved_count = reserved_reg;
  assign abort_active = aborting_reg;
  assign abort_index = abort_index_reg;
  assign fetch_stop = fetch_stop_reg;
  assign reading = reading_reg;
  assign err_req = err_req_reg;
  assign err_code = err_code_reg;
  assign err_addr = err_addr_reg;

endmodule
