// Lowest free entry of a busy vector
module dl_dma_pick #(
    parameter N = 16,
    parameter W = 4
) (
    input wire [N-1:0] busy,
    output reg found,
    output reg [W-1:0] index
);

  integer i;

  always @(*) begin
    found = 1'b0;
    index = {W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (!busy[i]) begin
        found = 1'b1;
        index = i[W-1:0];
      end
    end
  end

endmodule
