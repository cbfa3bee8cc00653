// Four-tracker formal configuration

package rim_cfg_pkg;

  localparam bit IsLarge = 1'b0;
  localparam int unsigned DataWidth = 256;
  localparam int unsigned NumTrackers = 4;
  localparam int unsigned ReservedReadTrackers = 1;
  localparam int unsigned ReservedWriteTrackers = 1;
  localparam int unsigned NumStreams = 2;
  localparam int unsigned NumBanks = 1;
  localparam int unsigned NumWriteBursts = 4;
  localparam int unsigned NumReadBursts = 4;

endpackage
