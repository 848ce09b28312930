// Channel load and Gram matrix of dl_chan
//
// A first pass over the H store finds the peak of every column, which sets its
// shift. The second pass reads H one layer column at a time, scales the column
// by its layer's QAM factor and shift, and forms column j of the upper triangle
// of G = Hs^H Hs, one entry (i, j), i <= j, in passes of N_LAYERS streams on
// the groups of the MAC array that the factorization and A leave free. Two
// passes of an entry go out together when two groups are free. Two column
// buffers let the next column arrive while the current one is in the array.
// Every scaled beat is also handed out for the dl_mf bank.
`include "dl_defs.vh"

module dl_chan_gram #(
    parameter N_STREAMS = 32,
    parameter N_LAYERS = 16,
    parameter HS_W = 16,
    parameter SUM_W = 40,
    parameter TAG_W = 9,
    parameter ARRAY_SUM_W = 64
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire [`DL_STREAMS_W-1:0] streams,
    input wire [`DL_QM_VEC_W-1:0] qm,
    input wire [`DL_HENTRY_W-1:0] hentry,

    output wire chan_h_rd,
    output wire [`DL_HENTRY_W-1:0] chan_h_entry,
    output wire [`DL_CHAN_H_BEAT_W-1:0] chan_h_beat,
    input wire [`DL_DATA_W-1:0] chan_h_data,

    output wire h_read_done,
    output wire [`DL_CHAN_COL_SHIFT_W*N_LAYERS-1:0] col_shift,

    output wire hs_valid,
    output wire [$clog2(N_LAYERS)-1:0] hs_layer,
    output wire hs_beat,
    output wire [`DL_DATA_W/`DL_CHAN_H_WORD_W*2*HS_W-1:0] hs_data,

    output wire mac_req,
    output wire mac_two,
    input wire mac_grant,
    input wire mac_grant_two,
    output wire [2*N_LAYERS*HS_W-1:0] mac_a_re,
    output wire [2*N_LAYERS*HS_W-1:0] mac_a_im,
    output wire [2*N_LAYERS*HS_W-1:0] mac_b_re,
    output wire [2*N_LAYERS*HS_W-1:0] mac_b_im,
    output wire [2*TAG_W-1:0] mac_tag,
    input wire [`DL_CHAN_SLOTS-1:0] mac_res_valid,
    input wire [`DL_CHAN_SLOTS*TAG_W-1:0] mac_res_tag,
    input wire [`DL_CHAN_SLOTS*ARRAY_SUM_W-1:0] mac_res_re,
    input wire [`DL_CHAN_SLOTS*ARRAY_SUM_W-1:0] mac_res_im,

    output wire g_valid,
    output wire [$clog2(N_LAYERS)-1:0] g_row,
    output wire [$clog2(N_LAYERS)-1:0] g_col,
    output wire [SUM_W-1:0] g_re,
    output wire [SUM_W-1:0] g_im,
    output wire done
);

  localparam LAYER_W = $clog2(N_LAYERS);
  localparam WORD_W = `DL_CHAN_H_WORD_W;
  localparam BEAT_STREAMS = `DL_DATA_W / WORD_W;
  localparam BEATS_PER_LAYER = (N_STREAMS + BEAT_STREAMS - 1) / BEAT_STREAMS;
  localparam PASS_LANES = N_LAYERS;
  localparam PASSES = N_STREAMS / PASS_LANES;
  localparam PASS_W = (PASSES > 1) ? $clog2(PASSES) : 1;
  localparam COL_W = N_STREAMS * HS_W;
  localparam ENTRY_TAG_W = 2 * LAYER_W + 1;
  localparam IQ_W = WORD_W / 2;
  localparam STREAM_W = `DL_STREAMS_W;
  localparam BEAT_W = `DL_CHAN_H_BEAT_W;
  localparam SHIFT_W = `DL_CHAN_COL_SHIFT_W;
  localparam SCALE_W = 17;
  localparam QM_W = 2;
  localparam BUFFERS = 2;
  // The peak times C is below 2^34
  localparam PEAK_W = IQ_W + SCALE_W + 1;
  localparam LENGTH_W = 7;
  localparam [SHIFT_W-1:0] HS_BITS = 15;
  // C_l = round(c_l * 2^16) per QAM order
  localparam [SCALE_W-1:0] SCALE_QPSK = 46341;
  localparam [SCALE_W-1:0] SCALE_16QAM = 20724;
  localparam [SCALE_W-1:0] SCALE_64QAM = 10112;
  localparam [SCALE_W-1:0] SCALE_256QAM = 5026;
  localparam [31:0] BEAT_WORD = BEAT_STREAMS;
  localparam [STREAM_W-1:0] BEAT_LIMIT = BEAT_WORD[STREAM_W-1:0];

  function automatic [SCALE_W-1:0] column_scale;
    input [QM_W-1:0] qm_code;
    begin
      case (qm_code)
        `DL_QM_QPSK: column_scale = SCALE_QPSK;
        `DL_QM_16QAM: column_scale = SCALE_16QAM;
        `DL_QM_64QAM: column_scale = SCALE_64QAM;
        default: column_scale = SCALE_256QAM;
      endcase
    end
  endfunction

  // Block parameters
  // Layer counts never exceed N_LAYERS
  reg [`DL_LAYERS_W-1:0] layers_reg;
  reg [`DL_STREAMS_W-1:0] streams_reg;
  reg [`DL_QM_VEC_W-1:0] qm_reg;
  reg [`DL_HENTRY_W-1:0] hentry_reg;
  reg busy_reg;

  wire two_beats = (BEATS_PER_LAYER > 1) && (streams_reg > BEAT_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      layers_reg <= {`DL_LAYERS_W{1'b0}};
      streams_reg <= {`DL_STREAMS_W{1'b0}};
      qm_reg <= {`DL_QM_VEC_W{1'b0}};
      hentry_reg <= {`DL_HENTRY_W{1'b0}};
    end else if (start) begin
      layers_reg <= layers;
      streams_reg <= streams;
      qm_reg <= qm;
      hentry_reg <= hentry;
    end
  end

  // H store reads, a peak pass over the whole block and then the Gram pass
  reg peak_pass_reg;
  reg [LAYER_W:0] read_col_reg;
  reg read_beat_reg;
  reg [BUFFERS-1:0] buf_busy_reg;
  reg [BUFFERS-1:0] buf_busy_next;
  reg peak_done_reg;

  reg peak_last_reg;
  wire read_active = busy_reg && (read_col_reg < layers_reg[LAYER_W:0]);
  wire read_go = read_active && (peak_pass_reg ? !peak_done_reg : (read_beat_reg || !buf_busy_reg[read_col_reg[0]]));
  wire read_last_beat = !two_beats || read_beat_reg;
  wire read_last_col = read_col_reg == layers_reg[LAYER_W:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_col_reg  <= {(LAYER_W + 1) {1'b0}};
      read_beat_reg <= 1'b0;
      peak_pass_reg <= 1'b1;
    end else if (start) begin
      read_col_reg  <= {(LAYER_W + 1) {1'b0}};
      read_beat_reg <= 1'b0;
      peak_pass_reg <= 1'b1;
    end else if (peak_last_reg) begin
      read_col_reg  <= {(LAYER_W + 1) {1'b0}};
      read_beat_reg <= 1'b0;
      peak_pass_reg <= 1'b0;
    end else if (read_go) begin
      read_beat_reg <= !read_last_beat;
      if (read_last_beat && !(peak_pass_reg && read_last_col)) begin
        read_col_reg <= read_col_reg + 1'b1;
      end
    end
  end

  wire [BEAT_W-1:0] read_col_wide = {{(BEAT_W - 1 - LAYER_W) {1'b0}}, read_col_reg};

  assign chan_h_rd = read_go;
  assign chan_h_entry = hentry_reg;
  assign chan_h_beat = two_beats ? {read_col_wide[BEAT_W-2:0], read_beat_reg} : read_col_wide;

  // Return path, RET_STAGES cycles behind the read
  localparam RET_STAGES = 2;
  localparam RET_LAST = RET_STAGES - 1;
  reg [RET_STAGES-1:0] ret_valid_reg;
  reg [RET_STAGES-1:0] ret_peak_reg;
  reg [RET_STAGES-1:0] ret_beat_reg;
  reg [RET_STAGES-1:0] ret_last_reg;
  reg [RET_STAGES-1:0] ret_block_last_reg;
  reg [LAYER_W-1:0] ret_col_reg[0:RET_STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_reg <= {RET_STAGES{1'b0}};
    end else begin
      ret_valid_reg <= {ret_valid_reg[RET_LAST-1:0], read_go};
    end
    ret_peak_reg <= {ret_peak_reg[RET_LAST-1:0], peak_pass_reg};
    ret_beat_reg <= {ret_beat_reg[RET_LAST-1:0], read_beat_reg};
    ret_last_reg <= {ret_last_reg[RET_LAST-1:0], read_go && read_last_beat};
    ret_block_last_reg <= {ret_block_last_reg[RET_LAST-1:0], read_go && read_last_beat && read_last_col};
    ret_col_reg[0] <= read_col_reg[LAYER_W-1:0];
    ret_col_reg[RET_LAST] <= ret_col_reg[RET_LAST-1];
  end

  wire [LAYER_W-1:0] ret_col = ret_col_reg[RET_LAST];
  wire ret_beat = ret_beat_reg[RET_LAST];
  wire ret_gram = ret_valid_reg[RET_LAST] && !ret_peak_reg[RET_LAST];

  assign h_read_done = ret_gram && ret_block_last_reg[RET_LAST];

  // Peak magnitude per column, then the column shift bitlen(peak * C) - 15
  //
  // The beat is registered on entry, and its peak is a compare tree over the
  // parts of the beat, registered after its first two levels. The Gram pass
  // starts as if the beat had not been registered, so the last column's
  // shift is written in the cycle before the first Gram beat looks it up,
  // which a block of one layer needs.
  localparam PARTS = 2 * BEAT_STREAMS;
  localparam PEAK_LEVELS = $clog2(PARTS);
  localparam PEAK_CUT = 2;
  localparam MAG_W = IQ_W + 1;

  function automatic [MAG_W-1:0] larger;
    input [MAG_W-1:0] first;
    input [MAG_W-1:0] second;
    begin
      larger = (second > first) ? second : first;
    end
  endfunction

  wire ret_peak = ret_valid_reg[RET_LAST] && ret_peak_reg[RET_LAST];
  wire [BEAT_STREAMS-1:0] ret_stream_used;
  wire [PARTS*MAG_W-1:0] peak_level[0:PEAK_LEVELS];
  reg beat_valid_reg;
  reg [LAYER_W-1:0] beat_col_reg;
  reg beat_second_reg;
  reg beat_col_last_reg;
  reg beat_block_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= ret_peak;
    end
    beat_col_reg <= ret_col;
    beat_second_reg <= ret_beat;
    beat_col_last_reg <= ret_last_reg[RET_LAST];
    beat_block_last_reg <= ret_block_last_reg[RET_LAST];
  end

  genvar v;
  genvar k;
  generate
    for (k = 0; k < PARTS; k = k + 1) begin : g_part
      reg [IQ_W-1:0] part_reg;

      always @(posedge clk) begin
        if (ret_peak) begin
          part_reg <= ret_stream_used[k/2] ? chan_h_data[IQ_W*k+:IQ_W] : {IQ_W{1'b0}};
        end
      end

      assign peak_level[0][MAG_W*k+:MAG_W] = part_reg[IQ_W-1] ? -{part_reg[IQ_W-1], part_reg} : {1'b0, part_reg};
    end

    for (v = 0; v < PEAK_LEVELS; v = v + 1) begin : g_peak_level
      localparam NODES = PARTS >> (v + 1);
      wire [NODES*MAG_W-1:0] node;

      for (k = 0; k < NODES; k = k + 1) begin : g_node
        assign node[MAG_W*k+:MAG_W] = larger(
            peak_level[v][MAG_W*2*k+:MAG_W], peak_level[v][MAG_W*(2*k+1)+:MAG_W]
        );
      end

      if (v == PEAK_CUT - 1) begin : g_reg
        reg [NODES*MAG_W-1:0] node_reg;

        always @(posedge clk) begin
          if (beat_valid_reg) begin
            node_reg <= node;
          end
        end

        assign peak_level[v+1] = {{((PARTS - NODES) * MAG_W) {1'b0}}, node_reg};
      end else begin : g_wire
        assign peak_level[v+1] = {{((PARTS - NODES) * MAG_W) {1'b0}}, node};
      end
    end
  endgenerate

  // Second half of the tree, merged with the column's first beat
  reg peak_valid_reg;
  reg [LAYER_W-1:0] peak_col_reg;
  reg peak_beat_reg;
  reg peak_col_last_reg;
  reg [MAG_W-1:0] peak_reg[0:N_LAYERS-1];
  reg signed [SHIFT_W-1:0] col_shift_reg[0:N_LAYERS-1];
  integer p;

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_valid_reg <= 1'b0;
    end else begin
      peak_valid_reg <= beat_valid_reg;
    end
    peak_col_reg <= beat_col_reg;
    peak_beat_reg <= beat_second_reg;
    peak_col_last_reg <= beat_col_last_reg;
  end

  wire [MAG_W-1:0] beat_peak = peak_level[PEAK_LEVELS][MAG_W-1:0];
  wire [MAG_W-1:0] held_peak = peak_reg[peak_col_reg];
  wire [MAG_W-1:0] col_peak = (peak_beat_reg && (beat_peak < held_peak)) ? held_peak : beat_peak;
  reg shift_valid_reg;
  reg [LAYER_W-1:0] shift_col_reg;
  reg [MAG_W-1:0] shift_peak_reg;
  reg [QM_W-1:0] shift_qm_reg;
  // The bit length of a 34-bit value never reaches 64
  reg [LENGTH_W-1:0] peak_length;
  reg [PEAK_W-1:0] peak_scaled;

  always @(*) begin
    peak_scaled = shift_peak_reg * column_scale(shift_qm_reg);
    peak_length = {LENGTH_W{1'b0}};
    for (p = 0; p < PEAK_W; p = p + 1) begin
      if (peak_scaled[p]) begin
        peak_length = p[LENGTH_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (peak_valid_reg) begin
      peak_reg[peak_col_reg] <= col_peak;
    end
    shift_col_reg  <= peak_col_reg;
    shift_peak_reg <= col_peak;
    shift_qm_reg   <= qm_reg[QM_W*peak_col_reg+:QM_W];
    if (shift_valid_reg) begin
      col_shift_reg[shift_col_reg] <= peak_length[SHIFT_W-1:0] - HS_BITS;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_valid_reg <= 1'b0;
      peak_last_reg   <= 1'b0;
      peak_done_reg   <= 1'b0;
    end else begin
      shift_valid_reg <= peak_valid_reg && peak_col_last_reg;
      peak_last_reg   <= beat_valid_reg && beat_block_last_reg;
      if (start) begin
        peak_done_reg <= 1'b0;
      end else if (read_go && peak_pass_reg && read_last_beat && read_last_col) begin
        peak_done_reg <= 1'b1;
      end
    end
  end

  genvar c;
  generate
    for (c = 0; c < N_LAYERS; c = c + 1) begin : g_shift_out
      assign col_shift[SHIFT_W*c+:SHIFT_W] = col_shift_reg[c];
    end
  endgenerate

  // Column scaling
  wire [BEAT_STREAMS*2*HS_W-1:0] scaled_reg;
  reg scaled_valid_reg;
  reg [LAYER_W-1:0] scaled_col_reg;
  reg scaled_beat_reg;
  reg scaled_last_reg;

  // The column's scale and shift are looked up a cycle before its beat
  // returns, because they fan out to every stream's multiplier
  wire [LAYER_W-1:0] early_col = ret_col_reg[RET_LAST-1];
  reg [SCALE_W-1:0] ret_scale_reg;
  reg [SHIFT_W-1:0] ret_shift_reg;

  always @(posedge clk) begin
    ret_scale_reg <= column_scale(qm_reg[QM_W*early_col+:QM_W]);
    ret_shift_reg <= col_shift_reg[early_col];
  end

  genvar s;
  generate
    for (s = 0; s < BEAT_STREAMS; s = s + 1) begin : g_scale
      localparam [STREAM_W-1:0] STREAM = s;
      wire [STREAM_W-1:0] stream = ret_beat ? BEAT_LIMIT + STREAM : STREAM;

      assign ret_stream_used[s] = stream < streams_reg;

      dl_chan_hscale #(
          .IQ_W(IQ_W),
          .SCALE_W(SCALE_W),
          .SHIFT_W(SHIFT_W),
          .HS_W(HS_W)
      ) u_scale (
          .clk(clk),
          .in_use(ret_stream_used[s]),
          .in_re(chan_h_data[WORD_W*s+:IQ_W]),
          .in_im(chan_h_data[WORD_W*s+IQ_W+:IQ_W]),
          .in_scale(ret_scale_reg),
          .in_shift(ret_shift_reg),
          .out_re(scaled_reg[2*HS_W*s+:HS_W]),
          .out_im(scaled_reg[2*HS_W*s+HS_W+:HS_W])
      );
    end
  endgenerate

  // Tags of the beat, two cycles through dl_chan_hscale
  reg scale_valid_reg;
  reg [LAYER_W-1:0] scale_col_reg;
  reg scale_beat_reg;
  reg scale_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg  <= 1'b0;
      scaled_valid_reg <= 1'b0;
    end else begin
      scale_valid_reg  <= ret_gram;
      scaled_valid_reg <= scale_valid_reg;
    end
    scale_col_reg   <= ret_col;
    scale_beat_reg  <= ret_beat;
    scale_last_reg  <= ret_last_reg[RET_LAST];
    scaled_col_reg  <= scale_col_reg;
    scaled_beat_reg <= scale_beat_reg;
    scaled_last_reg <= scale_last_reg;
  end

  assign hs_valid = scaled_valid_reg;
  assign hs_layer = scaled_col_reg;
  assign hs_beat  = scaled_beat_reg;
  assign hs_data  = scaled_reg;

  // Column buffers, one enable per stream and buffer
  reg [2*COL_W-1:0] buf_re_reg;
  reg [2*COL_W-1:0] buf_im_reg;
  reg [BUFFERS-1:0] buf_full_reg;
  genvar b;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_buffer
      for (s = 0; s < N_STREAMS; s = s + 1) begin : g_stream
        localparam integer BEAT_INDEX = s / BEAT_STREAMS;
        localparam [0:0] BEAT = BEAT_INDEX[0:0];
        localparam PART = s % BEAT_STREAMS;

        always @(posedge clk) begin
          if (scaled_valid_reg && (scaled_col_reg[0] == b)) begin
            if (scaled_beat_reg == BEAT) begin
              buf_re_reg[(b*N_STREAMS+s)*HS_W+:HS_W] <= scaled_reg[2*HS_W*PART+:HS_W];
              buf_im_reg[(b*N_STREAMS+s)*HS_W+:HS_W] <= scaled_reg[2*HS_W*PART+HS_W+:HS_W];
            end
            // With one beat per layer the upper half of the column is unused
            if ((BEATS_PER_LAYER > 1) && !two_beats && (s >= BEAT_STREAMS)) begin
              buf_re_reg[(b*N_STREAMS+s)*HS_W+:HS_W] <= {HS_W{1'b0}};
              buf_im_reg[(b*N_STREAMS+s)*HS_W+:HS_W] <= {HS_W{1'b0}};
            end
          end
        end
      end
    end
  endgenerate

  // Column store, read as the left operand of later columns
  wire col_complete = scaled_valid_reg && scaled_last_reg;
  reg store_write_reg;
  reg [LAYER_W-1:0] store_col_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_write_reg <= 1'b0;
    end else begin
      store_write_reg <= col_complete;
    end
    store_col_reg <= scaled_col_reg;
  end

  wire store_rd_en;
  wire [LAYER_W-1:0] store_rd_addr;
  wire [2*COL_W-1:0] store_rd_data;

  dl_ram_1r1w #(
      .WIDTH(2 * COL_W),
      .DEPTH(N_LAYERS)
  ) u_store (
      .clk(clk),
      .wr_en(store_write_reg),
      .wr_addr(store_col_reg),
      .wr_data({
        buf_im_reg[store_col_reg[0]*COL_W+:COL_W], buf_re_reg[store_col_reg[0]*COL_W+:COL_W]
      }),
      .rd_en(store_rd_en),
      .rd_addr(store_rd_addr),
      .rd_data(store_rd_data)
  );

  // Gram issue, entry (i, j) for i = 0..j, one pass or an even and odd pass
  reg [LAYER_W:0] gram_col_reg;
  reg [LAYER_W-1:0] gram_row_reg;
  reg [PASS_W-1:0] gram_pass_reg;

  wire gram_col_ready = buf_full_reg[gram_col_reg[0]] && !store_write_reg;
  wire gram_ready = busy_reg && !peak_pass_reg && (gram_col_reg < layers_reg[LAYER_W:0]) && gram_col_ready;
  wire gram_go = gram_ready && mac_grant;
  wire [PASS_W-1:0] gram_pass_end = mac_grant_two ? gram_pass_reg + 1'b1 : gram_pass_reg;
  wire gram_last_pass = (PASSES == 1) || ({{(32 - PASS_W) {1'b0}}, gram_pass_end} == PASSES - 1);
  wire gram_last_row = gram_row_reg == gram_col_reg[LAYER_W-1:0];

  assign mac_req = gram_ready;
  assign mac_two = (PASSES > 1) && !gram_pass_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      gram_col_reg  <= {(LAYER_W + 1) {1'b0}};
      gram_row_reg  <= {LAYER_W{1'b0}};
      gram_pass_reg <= {PASS_W{1'b0}};
    end else if (start) begin
      gram_col_reg  <= {(LAYER_W + 1) {1'b0}};
      gram_row_reg  <= {LAYER_W{1'b0}};
      gram_pass_reg <= {PASS_W{1'b0}};
    end else if (gram_go) begin
      gram_pass_reg <= gram_last_pass ? {PASS_W{1'b0}} : gram_pass_end + 1'b1;
      if (gram_last_pass) begin
        gram_row_reg <= gram_last_row ? {LAYER_W{1'b0}} : gram_row_reg + 1'b1;
        if (gram_last_row) begin
          gram_col_reg <= gram_col_reg + 1'b1;
        end
      end
    end
  end

  assign store_rd_en   = gram_go && (gram_pass_reg == 0);
  assign store_rd_addr = gram_row_reg;

  reg operand_col_finish_reg;
  reg [LAYER_W-1:0] operand_col_reg;
  // Buffer bookkeeping
  wire gram_col_finish = gram_go && gram_last_pass && gram_last_row;

  always @(*) begin
    buf_busy_next = buf_busy_reg;
    if (read_go && !peak_pass_reg && !read_beat_reg) begin
      buf_busy_next[read_col_reg[0]] = 1'b1;
    end
    if (operand_col_finish_reg) begin
      buf_busy_next[operand_col_reg[0]] = 1'b0;
    end
  end

  // Operand stage, one cycle after issue to match the store read
  reg operand_two_reg;
  reg operand_last_reg;
  reg [PASS_W-1:0] operand_pass_reg;
  reg [LAYER_W-1:0] operand_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      operand_col_finish_reg <= 1'b0;
      buf_busy_reg <= {BUFFERS{1'b0}};
      buf_full_reg <= {BUFFERS{1'b0}};
    end else begin
      operand_col_finish_reg <= gram_col_finish;
      buf_busy_reg <= start ? {BUFFERS{1'b0}} : buf_busy_next;
      if (start) begin
        buf_full_reg <= {BUFFERS{1'b0}};
      end else begin
        if (col_complete) begin
          buf_full_reg[scaled_col_reg[0]] <= 1'b1;
        end
        if (gram_col_finish) begin
          buf_full_reg[gram_col_reg[0]] <= 1'b0;
        end
      end
    end
    operand_two_reg  <= mac_grant_two;
    operand_last_reg <= gram_last_pass;
    operand_pass_reg <= gram_pass_reg;
    operand_row_reg  <= gram_row_reg;
    operand_col_reg  <= gram_col_reg[LAYER_W-1:0];
  end

  localparam PASS_BITS = PASS_LANES * HS_W;

  wire diagonal = operand_row_reg == operand_col_reg;
  wire [COL_W-1:0] left_re = diagonal ? buf_re_reg[operand_col_reg[0]*COL_W+:COL_W] : store_rd_data[COL_W-1:0];
  wire [COL_W-1:0] left_im = diagonal ? buf_im_reg[operand_col_reg[0]*COL_W+:COL_W] : store_rd_data[2*COL_W-1:COL_W];
  wire [COL_W-1:0] right_re = buf_re_reg[operand_col_reg[0]*COL_W+:COL_W];
  wire [COL_W-1:0] right_im = buf_im_reg[operand_col_reg[0]*COL_W+:COL_W];

  assign mac_a_re[PASS_BITS-1:0] = left_re[operand_pass_reg*PASS_BITS+:PASS_BITS];
  assign mac_a_im[PASS_BITS-1:0] = left_im[operand_pass_reg*PASS_BITS+:PASS_BITS];
  assign mac_b_re[PASS_BITS-1:0] = right_re[operand_pass_reg*PASS_BITS+:PASS_BITS];
  assign mac_b_im[PASS_BITS-1:0] = right_im[operand_pass_reg*PASS_BITS+:PASS_BITS];

  // The second pass is always the odd one of a pair
  generate
    if (PASSES > 1) begin : g_second
      localparam [PASS_W-1:0] ODD = 1;
      wire [PASS_W-1:0] odd_pass = operand_pass_reg | ODD;

      assign mac_a_re[2*PASS_BITS-1:PASS_BITS] = left_re[odd_pass*PASS_BITS+:PASS_BITS];
      assign mac_a_im[2*PASS_BITS-1:PASS_BITS] = left_im[odd_pass*PASS_BITS+:PASS_BITS];
      assign mac_b_re[2*PASS_BITS-1:PASS_BITS] = right_re[odd_pass*PASS_BITS+:PASS_BITS];
      assign mac_b_im[2*PASS_BITS-1:PASS_BITS] = right_im[odd_pass*PASS_BITS+:PASS_BITS];
    end else begin : g_single
      assign mac_a_re[2*PASS_BITS-1:PASS_BITS] = {PASS_BITS{1'b0}};
      assign mac_a_im[2*PASS_BITS-1:PASS_BITS] = {PASS_BITS{1'b0}};
      assign mac_b_re[2*PASS_BITS-1:PASS_BITS] = {PASS_BITS{1'b0}};
      assign mac_b_im[2*PASS_BITS-1:PASS_BITS] = {PASS_BITS{1'b0}};
    end
  endgenerate

  assign mac_tag = {
    {(TAG_W - ENTRY_TAG_W) {1'b0}},
    operand_row_reg,
    operand_col_reg,
    operand_last_reg,
    {(TAG_W - ENTRY_TAG_W) {1'b0}},
    operand_row_reg,
    operand_col_reg,
    operand_last_reg && !operand_two_reg
  };

  // Pass accumulation. The halves of up to two passes of one entry come back
  // together and are summed first, and the last pass marks both its halves.
  // The array's results are registered on entry, then summed in pairs, and
  // the pairs are added to the accumulator.
  localparam SLOTS = `DL_CHAN_SLOTS;
  reg [SLOTS-1:0] back_valid_reg;
  reg [SLOTS*ENTRY_TAG_W-1:0] back_tag_reg;
  reg [SLOTS*SUM_W-1:0] back_re_reg;
  reg [SLOTS*SUM_W-1:0] back_im_reg;
  wire [SLOTS*SUM_W-1:0] back_re;
  wire [SLOTS*SUM_W-1:0] back_im;
  wire [SLOTS-1:0] back_last;
  reg [ENTRY_TAG_W-1:0] back_tag;
  integer slot;
  genvar gs;

  always @(posedge clk) begin
    if (!rst_n) begin
      back_valid_reg <= {SLOTS{1'b0}};
    end else begin
      back_valid_reg <= mac_res_valid;
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      back_tag_reg[slot*ENTRY_TAG_W+:ENTRY_TAG_W] <= mac_res_tag[slot*TAG_W+:ENTRY_TAG_W];
      back_re_reg[slot*SUM_W+:SUM_W] <= mac_res_re[slot*ARRAY_SUM_W+:SUM_W];
      back_im_reg[slot*SUM_W+:SUM_W] <= mac_res_im[slot*ARRAY_SUM_W+:SUM_W];
    end
  end

  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_back
      assign back_re[gs*SUM_W+:SUM_W] = back_valid_reg[gs] ? back_re_reg[gs*SUM_W+:SUM_W] : {SUM_W{1'b0}};
      assign back_im[gs*SUM_W+:SUM_W] = back_valid_reg[gs] ? back_im_reg[gs*SUM_W+:SUM_W] : {SUM_W{1'b0}};
      assign back_last[gs] = back_valid_reg[gs] && back_tag_reg[gs*ENTRY_TAG_W];
    end
  endgenerate

  always @(*) begin
    back_tag = back_tag_reg[ENTRY_TAG_W-1:0];
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (back_valid_reg[slot]) begin
        back_tag = back_tag_reg[slot*ENTRY_TAG_W+:ENTRY_TAG_W];
      end
    end
  end

  reg sum_valid_reg;
  reg sum_last_reg;
  reg [ENTRY_TAG_W-1:1] sum_tag_reg;
  reg [SUM_W-1:0] low_re_reg;
  reg [SUM_W-1:0] low_im_reg;
  reg [SUM_W-1:0] high_re_reg;
  reg [SUM_W-1:0] high_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= |back_valid_reg;
    end
    sum_last_reg <= |back_last;
    sum_tag_reg <= back_tag[ENTRY_TAG_W-1:1];
    low_re_reg <= back_re[0*SUM_W+:SUM_W] + back_re[1*SUM_W+:SUM_W];
    high_re_reg <= back_re[2*SUM_W+:SUM_W] + back_re[3*SUM_W+:SUM_W];
    low_im_reg <= back_im[0*SUM_W+:SUM_W] + back_im[1*SUM_W+:SUM_W];
    high_im_reg <= back_im[2*SUM_W+:SUM_W] + back_im[3*SUM_W+:SUM_W];
  end

  reg [SUM_W-1:0] acc_re_reg;
  reg [SUM_W-1:0] acc_im_reg;
  reg acc_first_reg;
  reg out_valid_reg;
  reg [LAYER_W-1:0] out_row_reg;
  reg [LAYER_W-1:0] out_col_reg;

  wire [SUM_W-1:0] acc_re_base = acc_first_reg ? {SUM_W{1'b0}} : acc_re_reg;
  wire [SUM_W-1:0] acc_im_base = acc_first_reg ? {SUM_W{1'b0}} : acc_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_first_reg <= 1'b1;
      out_valid_reg <= 1'b0;
    end else begin
      if (start) begin
        acc_first_reg <= 1'b1;
      end else if (sum_valid_reg) begin
        acc_first_reg <= sum_last_reg;
      end
      out_valid_reg <= sum_valid_reg && sum_last_reg;
    end
    if (sum_valid_reg) begin
      acc_re_reg <= acc_re_base + low_re_reg + high_re_reg;
      acc_im_reg <= acc_im_base + low_im_reg + high_im_reg;
    end
    out_row_reg <= sum_tag_reg[ENTRY_TAG_W-1:LAYER_W+1];
    out_col_reg <= sum_tag_reg[LAYER_W:1];
  end

  assign g_valid = out_valid_reg;
  assign g_row = out_row_reg;
  assign g_col = out_col_reg;
  assign g_re = acc_re_reg;
  assign g_im = acc_im_reg;

  // Completion
  wire last_entry = out_valid_reg && ({1'b0, out_col_reg} == layers_reg[LAYER_W:0] - 1'b1) &&
      (out_row_reg == out_col_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else if (start) begin
      busy_reg <= 1'b1;
    end else if (last_entry) begin
      busy_reg <= 1'b0;
    end
  end

  assign done = last_entry;

endmodule
