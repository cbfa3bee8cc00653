// 1R1W RAM wrapper

module rim_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    parameter bit UseMacros = 1'b0,
    localparam int unsigned AddressWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                    clk,
    input  logic                    wr_enable_in,
    input  logic [AddressWidth-1:0] wr_address_in,
    input  logic [       Width-1:0] wr_data_in,
    input  logic [       Width-1:0] wr_mask_in,
    input  logic                    rd_enable_in,
    input  logic [AddressWidth-1:0] rd_address_in,
    output logic [       Width-1:0] rd_data_out
);

  // Read and write rules
  // Read data is registered and appears the cycle after rd_enable_in, and it
  // holds until the next enabled read. A read and a write of one address in the
  // same cycle return the old data. A mask bit of one writes that data bit.

  if (!UseMacros) begin : gen_array

    logic [Width-1:0] memory_q  [Depth];
    logic [Width-1:0] rd_data_q;

    // Write masked bits
    always_ff @(posedge clk) begin
      if (wr_enable_in) begin
        memory_q[wr_address_in] <= (memory_q[wr_address_in] & ~wr_mask_in) |
            (wr_data_in & wr_mask_in);
      end
    end

    // Register read data
    always_ff @(posedge clk) begin
      if (rd_enable_in) begin
        rd_data_q <= memory_q[rd_address_in];
      end
    end

    assign rd_data_out = rd_data_q;

  end else begin : gen_macros

    // The macro Liberty files time rdata_out from the rising edge of rclk, so
    // the macro registers its read data and no wrapper flop follows it. They
    // do not define a read of the word written at the same edge, so the old
    // data rule holds in the models only and must be confirmed with the real macro.

    // Macro shape
    // The 32-row register file is narrower than the deeper ones, so a 32-row
    // array is tiled in columns of its width.
    localparam int unsigned ShallowMacroWidth = 46;
    localparam int unsigned DeepMacroWidth = 64;
    localparam int unsigned MacroWidth = (Depth == 32) ? ShallowMacroWidth : DeepMacroWidth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [PaddedWidth-1:0] wr_data_padded;
    logic [PaddedWidth-1:0] wr_mask_padded;
    logic [PaddedWidth-1:0] rd_data_padded;

    // Pad to whole columns
    // Pad bits get a zero mask, so they are never written and read back unused.
    assign wr_data_padded = PaddedWidth'(wr_data_in);
    assign wr_mask_padded = PaddedWidth'(wr_mask_in);

    if (Depth != 128 && Depth != 64 && Depth != 32) begin : gen_depth_error
      $fatal(1, "rim_ram_1r1w with UseMacros needs Depth 128, 64 or 32");
    end

    for (genvar column = 0; column < Columns; column++) begin : gen_column
      if (Depth == 128) begin : gen_128
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .rdata_out(rd_data_padded[column*MacroWidth+:MacroWidth]),
            .wen_in(wr_enable_in),
            .ren_in(rd_enable_in),
            .raddr_in(rd_address_in),
            .waddr_in(wr_address_in),
            .wdata_in(wr_data_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in(wr_mask_padded[column*MacroWidth+:MacroWidth])
        );
      end else if (Depth == 64) begin : gen_64
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .rdata_out(rd_data_padded[column*MacroWidth+:MacroWidth]),
            .wen_in(wr_enable_in),
            .ren_in(rd_enable_in),
            .raddr_in(rd_address_in),
            .waddr_in(wr_address_in),
            .wdata_in(wr_data_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in(wr_mask_padded[column*MacroWidth+:MacroWidth])
        );
      end else if (Depth == 32) begin : gen_32
        fakeregfile_32x46 u_macro (
            .rclk(clk),
            .wclk(clk),
            .rdata_out(rd_data_padded[column*MacroWidth+:MacroWidth]),
            .wen_in(wr_enable_in),
            .ren_in(rd_enable_in),
            .raddr_in(rd_address_in),
            .waddr_in(wr_address_in),
            .wdata_in(wr_data_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in(wr_mask_padded[column*MacroWidth+:MacroWidth])
        );
      end
    end

    assign rd_data_out = rd_data_padded[Width-1:0];

    if (PaddedWidth > Width) begin : gen_pad
      logic [PaddedWidth-Width-1:0] rd_data_pad_unused;
      assign rd_data_pad_unused = rd_data_padded[PaddedWidth-1:Width];
    end

  end

endmodule
