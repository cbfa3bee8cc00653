// RAM wrapper unit test

module tb_rim_ram;

  localparam longint unsigned WatchdogCycles = 64'd50_000;

  import rim_common_tb_pkg::*;

  localparam int unsigned NumConfigs = 8;
  localparam int unsigned ConfigWidth[NumConfigs] = '{72, 130, 64, 72, 20, 672, 46, 45};
  localparam int unsigned ConfigDepth[NumConfigs] = '{64, 128, 128, 64, 24, 32, 32, 32};
  localparam bit ConfigMacros[NumConfigs] = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1};
  localparam int unsigned RandomCycles = 8000;
  localparam int unsigned MinimumCollisions = 100;

  logic                  clk;
  logic [NumConfigs-1:0] done;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar config_index = 0; config_index < NumConfigs; config_index++) begin : gen_config
    localparam int unsigned Width = ConfigWidth[config_index];
    localparam int unsigned Depth = ConfigDepth[config_index];
    localparam bit UseMacros = ConfigMacros[config_index];
    localparam int unsigned AddressWidth = (Depth > 1) ? $clog2(Depth) : 1;

    logic                           wr_enable;
    logic        [AddressWidth-1:0] wr_address;
    logic        [       Width-1:0] wr_data;
    logic        [       Width-1:0] wr_mask;
    logic                           rd_enable;
    logic        [AddressWidth-1:0] rd_address;
    logic        [       Width-1:0] rd_data;
    logic        [       Width-1:0] model         [Depth];
    logic        [       Width-1:0] expected_read;
    logic                           checking;
    logic                           read_seen;
    int unsigned                    reads;
    int unsigned                    collisions;

    rim_ram_1r1w #(
        .Width(Width),
        .Depth(Depth),
        .UseMacros(UseMacros)
    ) u_ram (
        .clk(clk),
        .wr_enable_in(wr_enable),
        .wr_address_in(wr_address),
        .wr_data_in(wr_data),
        .wr_mask_in(wr_mask),
        .rd_enable_in(rd_enable),
        .rd_address_in(rd_address),
        .rd_data_out(rd_data)
    );

    // Random vector of the RAM width
    function automatic logic [Width-1:0] random_word(rim_random random);
      logic [Width-1:0] value;
      logic [     63:0] bits;
      bits = '0;
      for (int unsigned position = 0; position < Width; position++) begin
        if (position % 64 == 0) begin
          bits = random.next64();
        end
        value[position] = bits[position%64];
      end
      return value;
    endfunction

    // Scoreboard
    // Read data must match the model the cycle after the read and hold until
    // the next read. A read of the address written at the same edge sees the
    // old word, so the model is read before it is written.
    always @(posedge clk) begin
      if (checking && read_seen) begin
        rim_check::check(rd_data == expected_read, $sformatf(
                         "%0dx%0d macros %0b: read %h, expected %h",
                         Depth,
                         Width,
                         UseMacros,
                         rd_data,
                         expected_read
                         ));
      end
      if (rd_enable) begin
        expected_read = model[rd_address];
        read_seen = 1'b1;
        reads++;
      end
      if (wr_enable) begin
        if (rd_enable && rd_address == wr_address) begin
          collisions++;
        end
        model[wr_address] = (model[wr_address] & ~wr_mask) | (wr_data & wr_mask);
      end
    end

    // Stimulus
    initial begin
      rim_random random;
      random = new(64'd6000 + 64'(config_index));
      wr_enable = 1'b0;
      wr_address = '0;
      wr_data = '0;
      wr_mask = '0;
      rd_enable = 1'b0;
      rd_address = '0;
      checking = 1'b0;
      read_seen = 1'b0;
      reads = 0;
      collisions = 0;
      done[config_index] = 1'b0;
      @(negedge clk);

      // Fill every word
      for (int unsigned address = 0; address < Depth; address++) begin
        wr_enable  = 1'b1;
        wr_address = AddressWidth'(address);
        wr_data    = random_word(random);
        wr_mask    = '1;
        @(negedge clk);
      end
      wr_enable = 1'b0;
      checking  = 1'b1;
      $display("[ram %0dx%0d macros %0b] filled", Depth, Width, UseMacros);

      // Random masked writes and reads
      for (int unsigned cycle = 0; cycle < RandomCycles; cycle++) begin
        wr_enable  = random.chance(70);
        wr_address = AddressWidth'(random.chance(40) ? random.below(4) : random.below(Depth));
        wr_data    = random_word(random);
        case (random.below(
            4
        ))
          0: wr_mask = '1;
          1: wr_mask = random_word(random) & random_word(random);
          2: wr_mask = (random.chance(20)) ? '0 : random_word(random);
          default: wr_mask = random_word(random);
        endcase
        rd_enable = random.chance(70);
        rd_address = random.chance(15) ? wr_address :
            AddressWidth'(random.chance(40) ? random.below(4) : random.below(Depth));
        @(negedge clk);
      end
      wr_enable = 1'b0;
      rd_enable = 1'b0;
      @(negedge clk);
      rim_check::check(
          collisions >= MinimumCollisions, $sformatf(
          "%0dx%0d: only %0d same-address read and write cycles", Depth, Width, collisions));
      $display("[ram %0dx%0d macros %0b] %0d cycles, %0d reads, %0d same-address collisions",
               Depth, Width, UseMacros, RandomCycles, reads, collisions);

      // Read back every word
      for (int unsigned address = 0; address < Depth; address++) begin
        rd_enable  = 1'b1;
        rd_address = AddressWidth'(address);
        @(negedge clk);
      end
      rd_enable = 1'b0;
      @(negedge clk);
      $display("[ram %0dx%0d macros %0b] final read-back of %0d words", Depth, Width, UseMacros,
               Depth);
      done[config_index] = 1'b1;
    end

    // Data sits in the macros
    // The first column's model array is compared with the model, which shows
    // the macro path is the one under test.
    if (UseMacros && Depth == 128) begin : gen_peek_128
      always @(posedge done[config_index]) begin
        for (int unsigned address = 0; address < Depth; address++) begin
          rim_check::check(
              u_ram.gen_macros.gen_column[0].gen_128.u_macro.memory_q[address] ==
              64'(model[address]),
              $sformatf("128x%0d: macro word %0d differs", Width, address));
        end
      end
    end else if (UseMacros && Depth == 64) begin : gen_peek_64
      always @(posedge done[config_index]) begin
        for (int unsigned address = 0; address < Depth; address++) begin
          rim_check::check(
              u_ram.gen_macros.gen_column[0].gen_64.u_macro.memory_q[address] ==
              64'(model[address]),
              $sformatf("64x%0d: macro word %0d differs", Width, address));
        end
      end
    end else if (UseMacros && Depth == 32) begin : gen_peek_32
      // Compare the written columns only
      // The wrapper masks the pad columns of a narrow word, so they keep
      // their power-up value.
      localparam int unsigned PeekWidth = (Width < 46) ? Width : 46;

      always @(posedge done[config_index]) begin
        for (int unsigned address = 0; address < Depth; address++) begin
          rim_check::check(
              u_ram.gen_macros.gen_column[0].gen_32.u_macro.memory_q[address][PeekWidth-1:0] ==
              PeekWidth'(model[address]),
              $sformatf("32x%0d: macro word %0d differs", Width, address));
        end
      end
    end
  end

  initial begin
    wait (done == '1);
    #1;
    rim_check::finish("tb_rim_ram");
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
