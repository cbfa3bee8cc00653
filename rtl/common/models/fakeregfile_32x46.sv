// ASAP7 32x46 register file model

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  // Timing follows the Liberty file
  // Address, data and enables are sampled at the clock edge, and rdata_out is
  // launched from rclk, so read data comes the cycle after ren_in. A read of the
  // address written at the same edge returns the old word.

  logic [45:0] memory_q[32];

  // Write masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Register read data
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end
  end

endmodule
