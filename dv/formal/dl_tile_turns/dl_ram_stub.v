// Storage-free stand-in for dl_ram_1r1w, for proofs that only watch the write port
module dl_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input wire clk,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output reg [WIDTH-1:0] rd_data
);

  always @(posedge clk) begin
    rd_data <= {WIDTH{1'b0}};
  end

endmodule
