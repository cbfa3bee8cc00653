// Saturating event counter

module rim_ras_counter #(
    parameter int unsigned Width = 32,
    parameter int unsigned AmountWidth = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear_in,
    input  logic [AmountWidth-1:0] amount_in,
    output logic [      Width-1:0] count_out
);

  logic [Width:0] sum;

  assign sum = {1'b0, count_out} + (Width + 1)'(amount_in);

  // Start again from this cycle's amount on a clear
  // Software clears the counter by a write, and events of the cycle of the
  // write are counted after the clear, so none is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_out <= '0;
    end else if (clear_in) begin
      count_out <= Width'(amount_in);
    end else if (amount_in != '0) begin
      count_out <= sum[Width] ? '1 : sum[Width-1:0];
    end
  end

endmodule
