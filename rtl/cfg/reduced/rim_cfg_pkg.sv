// Reduced build configuration

package rim_cfg_pkg;

  localparam bit IsLarge = 1'b0;
  localparam int unsigned DataWidth = 256;
  localparam int unsigned NumTrackers = 32;
  localparam int unsigned ReservedReadTrackers = 8;
  localparam int unsigned ReservedWriteTrackers = 8;
  localparam int unsigned NumStreams = 8;
  localparam int unsigned NumBanks = 1;
  localparam int unsigned NumWriteBursts = 32;
  localparam int unsigned NumReadBursts = 32;

endpackage
