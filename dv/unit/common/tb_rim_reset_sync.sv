// Reset synchronizer unit test

module tb_rim_reset_sync;

  localparam longint unsigned WatchdogCycles = 64'd10_000;

  import rim_common_tb_pkg::*;

  localparam int unsigned NumConfigs = 2;
  localparam int unsigned ConfigStages[NumConfigs] = '{2, 3};
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned Period = 2 * HalfPeriod;
  localparam int unsigned NumPulses = 300;

  logic                  clk;
  logic [NumConfigs-1:0] done;

  // Clock with rising edges at odd multiples of HalfPeriod
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  for (genvar config_index = 0; config_index < NumConfigs; config_index++) begin : gen_config
    localparam int unsigned Stages = ConfigStages[config_index];

    logic        rst_n_in;
    logic        rst_n_out;
    int unsigned edges_since_release;
    int unsigned releases;

    rim_reset_sync #(
        .Stages(Stages)
    ) u_sync (
        .clk(clk),
        .rst_n_in(rst_n_in),
        .rst_n_out(rst_n_out)
    );

    // Reference edge count
    // Output must be released exactly at the Stages-th rising edge that sees
    // the input high. Checks run one unit after the edge, and the stimulus
    // never moves the input in that unit.
    always @(posedge clk) begin
      if (rst_n_in) begin
        edges_since_release++;
      end
      #1;
      rim_check::check(rst_n_out == (rst_n_in && edges_since_release >= Stages), $sformatf(
                       "stages %0d: output %0b after %0d edges, input %0b",
                       Stages,
                       rst_n_out,
                       edges_since_release,
                       rst_n_in
                       ));
    end

    // Assertion follows the input at once
    always @(negedge rst_n_in) begin
      edges_since_release = 0;
      #1;
      rim_check::check(!rst_n_out, $sformatf("stages %0d: output not asserted at once", Stages));
    end

    // Release only at a clock edge
    always @(posedge rst_n_out) begin
      releases++;
      rim_check::check(($time % 64'(Period)) == 64'(HalfPeriod), $sformatf(
                       "stages %0d: output released at %0t, off the clock edge", Stages, $time));
    end

    // Wait a number of time units
    task automatic wait_units(int unsigned count);
      repeat (count) #1;
    endtask

    // Stimulus
    // Input edges fall between clock edges at random offsets, with pulses
    // shorter than a cycle and releases both shorter and longer than the chain.
    initial begin
      rim_random   random;
      int unsigned fall_offset;
      random = new(64'd5000 + 64'(config_index));
      done[config_index] = 1'b0;
      edges_since_release = 0;
      releases = 0;

      // Start the reset with a falling edge
      // A flop that starts at a random value with the input already low
      // would keep that value until the first clock edge.
      rst_n_in = 1'b1;
      #1;
      rst_n_in = 1'b0;
      repeat (2) @(posedge clk);
      wait_units(3);
      rst_n_in = 1'b1;
      repeat (Stages + 2) @(posedge clk);
      for (int unsigned pulse = 0; pulse < NumPulses; pulse++) begin
        @(posedge clk);
        fall_offset = 2 + random.below(Period - 4);
        wait_units(fall_offset);
        rst_n_in = 1'b0;
        if (random.chance(30)) begin
          wait_units(1 + random.below(Period - 2 - fall_offset));
        end else begin
          repeat (1 + random.below(4)) @(posedge clk);
          wait_units(2 + random.below(Period - 3));
        end
        rst_n_in = 1'b1;
        repeat (random.below(Stages + 3)) @(posedge clk);
      end
      repeat (Stages + 2) @(posedge clk);
      rim_check::check(releases > NumPulses / 2, $sformatf(
                       "stages %0d: only %0d releases seen", Stages, releases));
      $display("[reset_sync stages %0d] %0d input pulses, %0d output releases", Stages, NumPulses,
               releases);
      done[config_index] = 1'b1;
    end
  end

  initial begin
    wait (done == '1);
    rim_check::finish("tb_rim_reset_sync");
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
