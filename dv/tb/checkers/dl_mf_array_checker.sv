// Bound assertions of dl_mf_array: every result follows an operand set

module dl_mf_array_checker (
    input logic clk,
    input logic rst_n,
    input logic [2:0] sel_ahead,
    input logic in_valid,
    input logic out_valid
);

  // Operand sets in the pipe, counted from the array's ports
  int in_flight;
  always_ff @(posedge clk) begin
    if (!rst_n) in_flight <= 0;
    else in_flight <= in_flight + int'(in_valid) - int'(out_valid);
  end

  a_out_follows_in :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> in_flight > 0);

  // Every row picks exactly one operand source
  a_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(sel_ahead));

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 16);

endmodule

bind dl_mf_array dl_mf_array_checker u_dl_mf_array_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sel_ahead(sel_ahead),
    .in_valid(in_valid),
    .out_valid(out_valid)
);
