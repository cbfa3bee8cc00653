// Reset stage

// Keep each stage a module of its own in synthesis
// The ten stages of rim_top are identical, and synthesis would otherwise merge
// their flops into one that drives every unit's reset from one place.
(* keep_hierarchy *)
module rim_reset_stage (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  // Assert at once, release on the next edge
  // The flop is placed next to the unit it resets, so the unit sees its
  // reset launched by a register as its own constraints assume.
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_n_out <= 1'b0;
    end else begin
      rst_n_out <= 1'b1;
    end
  end

endmodule
