// Reset stage checker

module rim_reset_stage_checker (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out
);

  logic input_high_q;

  // Note the first edge since release
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      input_high_q <= 1'b0;
    end else begin
      input_high_q <= 1'b1;
    end
  end

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Output held while the input is asserted
  a_stage_held :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out)
  else $error("rim_reset_stage: output released while the input is asserted");

  // Release comes one edge after the input's
  a_stage_release :
  assert property (@(posedge clk) rst_n_out == input_high_q)
  else $error("rim_reset_stage: output %0b one edge after release %0b", rst_n_out, input_high_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_reset_stage rim_reset_stage_checker u_rim_reset_stage_checker (
    .clk(clk),
    .rst_n_in(rst_n_in),
    .rst_n_out(rst_n_out)
);
