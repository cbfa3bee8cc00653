// FIFO unit test

module tb_rim_fifo;

  localparam longint unsigned WatchdogCycles = 64'd50_000;

  import rim_common_tb_pkg::*;

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] value;
  } entry_t;

  localparam int unsigned NumConfigs = 5;
  localparam int unsigned ConfigDepth[NumConfigs] = '{1, 2, 3, 4, 8};
  localparam int unsigned SegmentCycles = 1500;
  localparam int unsigned StreamCycles = 200;
  localparam int unsigned NumSegments = 5;
  localparam int unsigned SegmentPushPercent[NumSegments] = '{90, 10, 50, 100, 70};
  localparam int unsigned SegmentPopPercent[NumSegments] = '{10, 90, 50, 30, 100};
  localparam int unsigned ClearPercent = 2;

  logic                  clk;
  logic [NumConfigs-1:0] done;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar config_index = 0; config_index < NumConfigs; config_index++) begin : gen_config
    localparam int unsigned Depth = ConfigDepth[config_index];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic                         rst_n;
    logic                         clear;
    logic                         push_valid;
    logic                         push_ready;
    entry_t                       push_data;
    logic                         pop_valid;
    logic                         pop_ready;
    entry_t                       pop_data;
    logic        [CountWidth-1:0] count;
    entry_t                       model      [$];
    int unsigned                  pops;
    int unsigned                  push_count;
    int unsigned                  clears;

    rim_fifo #(
        .T(entry_t),
        .Depth(Depth)
    ) u_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .clear_in(clear),
        .push_valid_in(push_valid),
        .push_ready_out(push_ready),
        .push_data_in(push_data),
        .pop_valid_out(pop_valid),
        .pop_ready_in(pop_ready),
        .pop_data_out(pop_data),
        .count_out(count)
    );

    // Scoreboard
    // A push is accepted exactly when the model holds fewer than Depth entries.
    // A clear empties the model after the pop of its cycle and loses the push.
    always @(posedge clk) begin
      if (!rst_n) begin
        rim_check::check(count == '0 && !pop_valid, $sformatf(
                         "depth %0d: count %0d or valid during reset", Depth, count));
      end else begin
        rim_check::check(count == CountWidth'(model.size()), $sformatf(
                         "depth %0d: count %0d, model %0d", Depth, count, model.size()));
        rim_check::check(pop_valid == (model.size() != 0), $sformatf(
                         "depth %0d: pop_valid %0b, model %0d", Depth, pop_valid, model.size()));
        rim_check::check(push_ready == (model.size() < Depth), $sformatf(
                         "depth %0d: push_ready %0b, model %0d", Depth, push_ready, model.size()));
        if (pop_valid && pop_ready && model.size() != 0) begin
          rim_check::check(pop_data == model[0], $sformatf(
                           "depth %0d: popped %h, expected %h", Depth, pop_data, model[0]));
          void'(model.pop_front());
          pops++;
        end
        if (clear) begin
          model.delete();
          clears++;
        end else if (push_valid && push_ready) begin
          model.push_back(push_data);
          push_count++;
        end
      end
    end

    // Stimulus
    initial begin
      rim_random   random;
      int unsigned pops_before;
      random = new(64'd2000 + 64'(config_index));
      done[config_index] = 1'b0;

      // Start the reset with a falling edge
      // A flop that starts at a random value with the reset already low
      // would keep that value until the first clock edge.
      rst_n = 1'b1;
      #1;
      rst_n = 1'b0;
      clear = 1'b0;
      push_valid = 1'b0;
      push_data = '0;
      pop_ready = 1'b0;
      pops = 0;
      push_count = 0;
      clears = 0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;

      // Random traffic with backpressure and clears
      for (int unsigned segment = 0; segment < NumSegments; segment++) begin
        repeat (SegmentCycles) begin
          push_valid = random.chance(SegmentPushPercent[segment]);
          push_data  = entry_t'(random.next64());
          pop_ready  = random.chance(SegmentPopPercent[segment]);
          clear      = random.chance(ClearPercent);
          @(negedge clk);
        end
      end
      clear = 1'b0;
      rim_check::check(clears != 0, $sformatf("depth %0d: no clear in the random traffic", Depth));
      $display("[fifo depth %0d] random traffic: %0d pushes, %0d pops, %0d clears", Depth,
               push_count, pops, clears);

      // Clear a full FIFO with a push and a pop in the same cycle
      pop_ready  = 1'b0;
      push_valid = 1'b1;
      repeat (Depth + 1) begin
        push_data = entry_t'(random.next64());
        @(negedge clk);
      end
      rim_check::check(model.size() == Depth, $sformatf("depth %0d: not full before clear", Depth));
      pop_ready = 1'b1;
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
      push_valid = 1'b0;
      pop_ready = 1'b0;
      rim_check::check(count == '0 && !pop_valid, $sformatf(
                       "depth %0d: count %0d after a clear", Depth, count));
      @(negedge clk);
      $display("[fifo depth %0d] clear of a full FIFO checked", Depth);

      // Stream at full rate
      // With push_ready from the count only, Depth 1 carries one entry every two cycles.
      push_valid  = 1'b1;
      pop_ready   = 1'b1;
      pops_before = pops;
      repeat (StreamCycles) begin
        push_data = entry_t'(random.next64());
        @(negedge clk);
      end
      if (Depth == 1) begin
        rim_check::check(pops - pops_before >= StreamCycles / 2 - 1, $sformatf(
                         "depth 1: %0d pops in %0d cycles", pops - pops_before, StreamCycles));
      end else begin
        rim_check::check(
            pops - pops_before >= StreamCycles - 2, $sformatf(
            "depth %0d: %0d pops in %0d cycles", Depth, pops - pops_before, StreamCycles));
      end
      $display("[fifo depth %0d] streaming: %0d pops in %0d cycles", Depth, pops - pops_before,
               StreamCycles);

      // Reset in mid-traffic
      pop_ready = 1'b0;
      repeat (Depth) begin
        push_data = entry_t'(random.next64());
        @(negedge clk);
      end
      rim_check::check(model.size() == Depth, $sformatf("depth %0d: not full before reset", Depth));
      rst_n = 1'b0;
      model.delete();
      repeat (2) @(negedge clk);
      rst_n = 1'b1;

      // Push and pop in the first cycle after reset
      pops_before = pops;
      push_valid = 1'b1;
      push_data = entry_t'(random.next64());
      pop_ready = 1'b1;
      @(negedge clk);
      push_valid = 1'b0;
      @(negedge clk);
      rim_check::check(pops == pops_before + 1 && model.size() == 0, $sformatf(
                       "depth %0d: first push after reset not popped", Depth));
      pop_ready = 1'b0;
      $display("[fifo depth %0d] reset in mid-traffic and first-cycle push checked", Depth);
      done[config_index] = 1'b1;
    end
  end

  initial begin
    wait (done == '1);
    rim_check::finish("tb_rim_fifo");
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
