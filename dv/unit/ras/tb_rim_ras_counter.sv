// Saturating counter unit test

module tb_rim_ras_counter;

  localparam longint unsigned WatchdogCycles = 64'd100_000;

  import rim_common_tb_pkg::*;

  // A narrow counter reaches its top in a few hundred cycles. rim_ras uses
  // the same module at 32 bits, where the top is out of reach in simulation.
  localparam string TestName = "tb_rim_ras_counter";
  localparam int unsigned Width = 8;
  localparam int unsigned NumConfigs = 2;
  localparam int unsigned ConfigAmountWidth[NumConfigs] = '{2, 1};
  localparam int unsigned RandomCycles = 20_000;
  localparam longint unsigned Top = (64'd1 << Width) - 1;

  logic            clk;
  logic            rst_n;
  logic            clear;
  int unsigned     amount;
  longint unsigned saturated_cycles;
  longint unsigned clear_cycles;
  rim_random       rnd;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar config_index = 0; config_index < NumConfigs; config_index++) begin : gen_config
    localparam int unsigned AmountWidth = ConfigAmountWidth[config_index];
    localparam int unsigned AmountMax = (1 << AmountWidth) - 1;

    logic            [AmountWidth-1:0] config_amount;
    logic            [      Width-1:0] count;
    longint unsigned                   model;

    // Each counter takes the shared amount within its own range
    assign config_amount = AmountWidth'((amount > AmountMax) ? AmountMax : amount);

    rim_ras_counter #(
        .Width      (Width),
        .AmountWidth(AmountWidth)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear_in (clear),
        .amount_in(config_amount),
        .count_out(count)
    );

    // Compare with the model, then advance it
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model = 0;
      end else begin
        rim_check::check(64'(count) == model, $sformatf(
                         "amount width %0d: count %0d, expected %0d", AmountWidth, count, model));
        if (clear) begin
          model = 64'(config_amount);
        end else if (model + 64'(config_amount) > Top) begin
          model = Top;
        end else begin
          model = model + 64'(config_amount);
        end
      end
    end
  end

  // Count the cycles spent at the top and with a clear
  always @(posedge clk) begin
    if (rst_n) begin
      saturated_cycles += longint'(gen_config[0].count == Width'(Top));
      clear_cycles += longint'(clear);
    end
  end

  // Drive one amount and clear for a number of cycles
  task automatic drive(int unsigned cycle_amount, logic cycle_clear, int unsigned cycles);
    @(negedge clk);
    amount = cycle_amount;
    clear  = cycle_clear;
    repeat (cycles) @(negedge clk);
    amount = 0;
    clear  = 1'b0;
  endtask

  // Check both counters against a value given by the test
  task automatic expect_count(longint unsigned wide, longint unsigned narrow, string what);
    @(negedge clk);
    rim_check::check(64'(gen_config[0].count) == wide, $sformatf(
                     "%s: count %0d, expected %0d", what, gen_config[0].count, wide));
    rim_check::check(64'(gen_config[1].count) == narrow, $sformatf(
                     "%s: one-bit count %0d, expected %0d", what, gen_config[1].count, narrow));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rnd = new(64'(seed));
    saturated_cycles = 0;
    clear_cycles = 0;
    amount = 0;
    clear = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("[%0t] counter: the largest amount in every cycle up to the top", $time);
    drive(2, 1'b0, int'(Top / 2) - 1);
    expect_count(Top - 3, Top / 2 - 1, "two below the top");
    drive(2, 1'b0, 1);
    expect_count(Top - 1, Top / 2, "one below the top");
    drive(2, 1'b0, 1);
    expect_count(Top, Top / 2 + 1, "a sum past the top stops at it");
    drive(2, 1'b0, int'(Top));
    expect_count(Top, Top, "both counters stay at the top");

    $display("[%0t] counter: clears in the cycle of an amount", $time);
    drive(2, 1'b1, 1);
    expect_count(2, 1, "a clear keeps the amount of its cycle");
    drive(0, 1'b1, 1);
    expect_count(0, 0, "a clear without an amount");
    drive(1, 1'b0, int'(Top) - 1);
    expect_count(Top - 1, Top - 1, "one below the top by single steps");
    drive(1, 1'b0, 1);
    expect_count(Top, Top, "a single step reaches the top");
    drive(1, 1'b1, 1);
    expect_count(1, 1, "a clear of a saturated counter");

    $display("[%0t] counter: %0d random cycles", $time, RandomCycles);
    for (int unsigned step = 0; step < RandomCycles; step++) begin
      @(negedge clk);
      amount = rnd.chance(90) ? 2 : rnd.below(2);
      clear  = (rnd.below(1000) < 3);
    end
    @(negedge clk);
    amount = 0;
    clear  = 1'b0;
    @(negedge clk);

    $display("[%0t] counter: %0d cycles at the top, %0d cycles with a clear", $time,
             saturated_cycles, clear_cycles);
    rim_check::check(saturated_cycles > 100, "the random run spent too little time at the top");
    rim_check::finish(TestName);
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
