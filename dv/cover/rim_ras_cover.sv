// Register cover points

// The cover module reads the APB signals and the parked count event.
module rim_ras_cover
  import rim_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          apb_psel,
    input logic                          apb_penable,
    input logic                          apb_pwrite,
    input logic       [ApbAddrWidth-1:0] apb_paddr,
    input logic       [ApbDataWidth-1:0] apb_pwdata,
    input logic       [             3:0] apb_pstrb,
    input logic                          apb_pready,
    input err_event_t                    parked_error
);

  logic                    apb_done;
  logic                    apb_read;
  logic                    apb_write;
  logic [ApbDataWidth-1:0] apb_written;

  // Completed APB accesses
  assign apb_done  = apb_psel && apb_penable && apb_pready;
  assign apb_read  = apb_done && !apb_pwrite;
  assign apb_write = apb_done && apb_pwrite;

  // Set the written bits that their byte strobes let through
  always_comb begin
    for (int i = 0; i < ApbDataWidth; i++) begin
      apb_written[i] = apb_write && apb_pstrb[i/8] && apb_pwdata[i];
    end
  end

  // Every register read
  read_id :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegId));
  read_build :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegBuild));
  read_control :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegControl));
  read_status :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegStatus));
  read_link_control :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegLinkControl));
  read_link_status :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegLinkStatus));
  read_irq_status :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegIrqStatus));
  read_irq_enable :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegIrqEnable));
  read_timeout_base :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegTimeoutBase));
  read_parked_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegParkedThreshold));
  read_parked_count :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegParkedCount));
  read_first_error :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegFirstError));
  read_first_error_addr_low :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegFirstErrorAddrLow));
  read_first_error_addr_high :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegFirstErrorAddrHigh));
  read_error_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegErrorOverflow));
  read_ecc_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegEccCorrected));
  read_ecc_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegEccUncorrected));
  read_late_responses :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegLateResponses));
  read_fence_low :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegFenceLow));
  read_fence_high :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && (apb_paddr == RegFenceHigh));

  // Every writable field written
  // A counter is cleared by any write, and every other field is written with
  // a one in it.
  write_control_hold_down :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegControl) && (|apb_written[0]));
  write_control_drain_request :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegControl) && (|apb_written[1]));
  write_link_control_drain_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegLinkControl) && (|apb_written[15:0]));
  write_irq_status_events :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegIrqStatus) && (|apb_written[13:1]));
  write_irq_enable_enables :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegIrqEnable) && (|apb_written[13:1]));
  write_timeout_base_base :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegTimeoutBase) && (|apb_written[15:0]));
  write_parked_threshold_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegParkedThreshold) && (|apb_written[15:0]));
  write_first_error_valid :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegFirstError) && (|apb_written[31]));
  write_error_overflow_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegErrorOverflow) && (|apb_written[0]));
  write_ecc_corrected_count :
  cover property (@(posedge clk) disable iff (!rst_n) apb_write && (apb_paddr == RegEccCorrected));
  write_ecc_uncorrected_count :
  cover property (@(posedge clk) disable iff (!rst_n) apb_write && (apb_paddr == RegEccUncorrected));
  write_late_responses_count :
  cover property (@(posedge clk) disable iff (!rst_n) apb_write && (apb_paddr == RegLateResponses));
  write_fence_clear_low_clear :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegFenceClearLow) && (|apb_written[31:0]));
  write_fence_clear_high_clear :
  cover property (@(posedge clk) disable iff (!rst_n) (apb_paddr == RegFenceClearHigh) && (|apb_written[31:0]));

  // The parked count rising above its threshold, which rim_ras logs itself
  logged_parked :
  cover property (@(posedge clk) disable iff (!rst_n) parked_error.valid);

endmodule

bind rim_ras rim_ras_cover u_rim_ras_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_paddr   (apb_paddr),
    .apb_pwdata  (apb_pwdata),
    .apb_pstrb   (apb_pstrb),
    .apb_pready  (apb_pready),
    .parked_error(parked_error)
);
