// Reset from X check

int errors = 0;

// Reset the unit and check its control outputs
// The testbench that includes this declares clk, rst_n, ResetCycles,
// CheckCycles and the wire control that collects the outputs checked.
task automatic check_reset_from_x();

  // Check that the flops start unknown, or the test proves nothing
  #0.1;
  $display("reset: outputs before reset %b", control);
  if (!$isunknown(control)) begin
    $display("ERROR reset: every output is known before the reset");
    errors++;
  end

  // Assert the reset before the first clock edge
  rst_n = 1'b0;

  // Hold the reset, then release it away from the clock edge
  repeat (ResetCycles) @(posedge clk);
  #0.5 rst_n = 1'b1;
  $display("reset: released at %0t", $realtime);

  // Check every output on every cycle after the release
  repeat (CheckCycles) begin
    @(negedge clk);
    if ($isunknown(control)) begin
      $display("ERROR reset: unknown output at %0t: %b", $realtime, control);
      errors++;
    end
  end
  $display("reset: outputs after %0d cycles %b", CheckCycles, control);

  if (errors == 0) begin
    $display("test_reset_from_x: PASS");
  end else begin
    $display("test_reset_from_x: FAIL, %0d cycles with unknown outputs", errors);
  end
  $finish;
endtask
