// Registers and error logs

module rim_ras
  import rim_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic [ApbDataWidth-1:0] apb_pwdata,
    input  logic [ApbStrbWidth-1:0] apb_pstrb,
    input  logic [ApbProtWidth-1:0] apb_pprot,
    output logic                    apb_pready,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic                    apb_pslverr,

    // Error interrupt
    output logic rim_irq,

    // Error events
    input err_event_t  axi_ras_error,
    input err_event_t  trk_ras_error,
    input err_event_t  lbuf_ras_error,
    input ecc_counts_t lbuf_ras_ecc_counts,
    input err_event_t  link_ras_parity_error,
    input err_event_t  link_ras_protocol_error,

    // Link control and state
    output link_control_t ras_link_control,
    input  link_state_e   link_ras_state,

    // Timeouts, parked trackers and fences
    output timeout_base_t ras_trk_timeout_base,
    input  trk_count_t    trk_ras_parked_count,
    input  stream_vec_t   order_ras_fenced,
    output stream_vec_t   ras_order_fence_clear,
    output stream_vec_t   ras_order_fence_set
);

  localparam int unsigned NumSources = 6;
  localparam int unsigned NumCodes = 1 << $bits(err_code_e);
  localparam int unsigned CounterWidth = 32;
  localparam timeout_base_t TimeoutBaseReset = 16'h0400;
  localparam drain_timeout_t DrainTimeoutReset = 16'h0040;

  // Status and enable bits exist only for the defined codes, ERR_AXI_PROTOCOL to ERR_LOST_LINE
  localparam logic [NumCodes-1:0] DefinedCodes =
      NumCodes'((1 << (int'(ERR_LOST_LINE) + 1)) - (1 << int'(ERR_AXI_PROTOCOL)));

  // Status bits that only the line buffer's ECC counts set
  localparam logic [NumCodes-1:0] EccCodes =
      NumCodes'((1 << int'(ERR_ECC_CORRECTED)) | (1 << int'(ERR_ECC_UNCORRECTED)));

  typedef logic [CounterWidth-1:0] counter_t;

  // Register layouts
  localparam int unsigned ByteFieldWidth = 8;
  localparam int unsigned ControlFieldWidth = 16;
  localparam int unsigned LinkStateWidth = $bits(link_state_e);
  localparam int unsigned ErrorCodeWidth = $bits(err_code_e);
  localparam int unsigned ControlReservedWidth = ApbDataWidth - 2;
  localparam int unsigned StatusReservedWidth = ApbDataWidth - 2 - LinkStateWidth;
  localparam int unsigned FirstErrorLowWidth = ControlFieldWidth - ByteFieldWidth - ErrorCodeWidth;
  localparam int unsigned FirstErrorHighWidth = ControlFieldWidth - 1 - AxiStreamWidth;
  localparam int unsigned OverflowReservedWidth = ApbDataWidth - 1;

  typedef logic [ByteFieldWidth-1:0] byte_field_t;
  typedef logic [ControlFieldWidth-1:0] control_field_t;

  typedef struct packed {
    byte_field_t    beat_bytes;
    byte_field_t    streams;
    control_field_t trackers;
  } reg_build_t;

  typedef struct packed {
    logic [ControlReservedWidth-1:0] reserved;
    logic                            drain_request;
    logic                            hold_down;
  } reg_control_t;

  typedef struct packed {
    logic [StatusReservedWidth-1:0] reserved;
    logic                           fenced;
    logic                           irq;
    link_state_e                    link_state;
  } reg_status_t;

  typedef struct packed {
    logic                           valid;
    logic [FirstErrorHighWidth-1:0] reserved_high;
    logic [AxiStreamWidth-1:0]      stream;
    byte_field_t                    tracker;
    logic [FirstErrorLowWidth-1:0]  reserved_low;
    err_code_e                      code;
  } reg_first_error_t;

  typedef struct packed {
    logic [OverflowReservedWidth-1:0] reserved;
    logic                             overflow;
  } reg_overflow_t;

  // Error sources, most severe first
  err_event_t [NumSources-1:0] source_error;
  err_event_t                  parked_error;

  assign source_error[0] = link_ras_parity_error;
  assign source_error[1] = link_ras_protocol_error;
  assign source_error[2] = trk_ras_error;
  assign source_error[3] = lbuf_ras_error;
  assign source_error[4] = axi_ras_error;
  assign source_error[5] = parked_error;

  // Classify this cycle's events
  logic [NumSources-1:0] source_logged;
  logic [  NumCodes-1:0] code_seen;
  logic                  late_seen;

  always_comb begin
    code_seen = '0;
    late_seen = 1'b0;
    for (int source = 0; source < NumSources; source++) begin
      source_logged[source] = source_error[source].valid &&
                              (source_error[source].code != ERR_NONE) &&
                              (source_error[source].code != ERR_ECC_CORRECTED) &&
                              (source_error[source].code != ERR_LATE_RESPONSE);
      if (source_error[source].valid) begin
        code_seen[source_error[source].code] = 1'b1;
        late_seen = late_seen || (source_error[source].code == ERR_LATE_RESPONSE);
      end
    end
  end

  // Line buffer ECC counts
  logic ecc_corrected_seen;
  logic ecc_uncorrected_seen;
  logic ecc_dropped_seen;

  assign ecc_corrected_seen   = (lbuf_ras_ecc_counts.corrected != '0);
  assign ecc_uncorrected_seen = (lbuf_ras_ecc_counts.uncorrected != '0);
  assign ecc_dropped_seen     = (lbuf_ras_ecc_counts.dropped != '0);

  // Pick the event to log
  logic       log_valid;
  // The event's valid bit is carried by log_valid
  /* verilator lint_off UNUSEDSIGNAL */
  err_event_t log_event;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       log_several;

  always_comb begin
    log_valid   = 1'b0;
    log_event   = '0;
    log_several = 1'b0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (source_logged[source]) begin
        log_several = log_valid;
        log_valid   = 1'b1;
        log_event   = source_error[source];
      end
    end
  end

  // APB decode
  logic apb_access;
  logic apb_write;
  logic apb_read;
  logic apb_known;

  // Hold PREADY low until the block has left reset
  logic apb_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_open_q <= 1'b0;
    end else begin
      apb_open_q <= 1'b1;
    end
  end

  assign apb_access = apb_psel && apb_penable && apb_open_q;
  assign apb_write  = apb_access && apb_pwrite;
  assign apb_read   = apb_access && !apb_pwrite;
  assign apb_pready = apb_open_q;

  always_comb begin
    unique case (apb_paddr)
      RegId, RegBuild, RegControl, RegStatus, RegLinkControl, RegLinkStatus, RegIrqStatus,
      RegIrqEnable, RegTimeoutBase, RegParkedThreshold, RegParkedCount, RegFirstError,
      RegFirstErrorAddrLow, RegFirstErrorAddrHigh, RegErrorOverflow, RegEccCorrected,
      RegEccUncorrected, RegLateResponses, RegFenceLow, RegFenceHigh, RegFenceClearLow,
      RegFenceClearHigh:
      apb_known = 1'b1;
      default: apb_known = 1'b0;
    endcase
  end

  // Apply the byte strobes of a write to a register value
  function automatic logic [ApbDataWidth-1:0] strobe_merge(logic [ApbDataWidth-1:0] old_value,
                                                           logic [ApbDataWidth-1:0] new_value,
                                                           logic [ApbStrbWidth-1:0] strobe);
    logic [ApbDataWidth-1:0] merged;
    for (int lane = 0; lane < ApbStrbWidth; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  // Only the low half of a control register is writable
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [ApbDataWidth-1:0] write_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  control_field_t                    write_data;
  logic           [ApbDataWidth-1:0] write_ones;

  assign write_ones = strobe_merge('0, apb_pwdata, apb_pstrb);

  // Control registers
  logic                          hold_down_q;
  logic                          drain_request_q;
  drain_timeout_t                drain_timeout_q;
  timeout_base_t                 timeout_base_q;
  control_field_t                parked_threshold_q;
  logic           [NumCodes-1:0] irq_enable_q;
  reg_control_t                  control_value;

  assign control_value = '{reserved: '0, drain_request: drain_request_q, hold_down: hold_down_q};

  // Merge a write into the writable low half of a control register
  always_comb begin
    unique case (apb_paddr)
      RegControl: write_merged = strobe_merge(control_value, apb_pwdata, apb_pstrb);
      RegLinkControl:
      write_merged = strobe_merge(ApbDataWidth'(drain_timeout_q), apb_pwdata, apb_pstrb);
      RegIrqEnable: write_merged = strobe_merge(ApbDataWidth'(irq_enable_q), apb_pwdata, apb_pstrb);
      RegTimeoutBase:
      write_merged = strobe_merge(ApbDataWidth'(timeout_base_q), apb_pwdata, apb_pstrb);
      RegParkedThreshold:
      write_merged = strobe_merge(ApbDataWidth'(parked_threshold_q), apb_pwdata, apb_pstrb);
      default: write_merged = apb_pwdata;
    endcase
  end

  assign write_data = control_field_t'(write_merged);

  // Written and one bits in the register layouts
  // Each register takes only its writable fields from them.
  /* verilator lint_off UNUSEDSIGNAL */
  reg_control_t     control_written;
  reg_control_t     control_ones;
  reg_first_error_t first_error_ones;
  reg_overflow_t    overflow_ones;
  /* verilator lint_on UNUSEDSIGNAL */

  assign control_written  = reg_control_t'(write_merged);
  assign control_ones     = reg_control_t'(write_ones);
  assign first_error_ones = reg_first_error_t'(write_ones);
  assign overflow_ones    = reg_overflow_t'(write_ones);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_down_q        <= 1'b0;
      drain_timeout_q    <= DrainTimeoutReset;
      timeout_base_q     <= TimeoutBaseReset;
      parked_threshold_q <= '0;
      irq_enable_q       <= '0;
    end else if (apb_write) begin
      if (apb_paddr == RegControl) begin
        hold_down_q <= control_written.hold_down;
      end
      if (apb_paddr == RegLinkControl) begin
        drain_timeout_q <= write_data;
      end
      if (apb_paddr == RegTimeoutBase) begin
        timeout_base_q <= write_data;
      end
      if (apb_paddr == RegParkedThreshold) begin
        parked_threshold_q <= write_data;
      end
      if (apb_paddr == RegIrqEnable) begin
        irq_enable_q <= write_data[NumCodes-1:0] & DefinedCodes;
      end
    end
  end

  // Hold a drain request until the link starts draining
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_request_q <= 1'b0;
    end else if (apb_write && (apb_paddr == RegControl) && control_ones.drain_request) begin
      drain_request_q <= 1'b1;
    end else if (link_ras_state == LINK_DRAIN) begin
      drain_request_q <= 1'b0;
    end
  end

  assign ras_link_control.hold_down     = hold_down_q;
  assign ras_link_control.drain_request = drain_request_q;
  assign ras_link_control.drain_timeout = drain_timeout_q;
  assign ras_trk_timeout_base           = timeout_base_q;

  // Parked trackers above the threshold
  // The event is raised when the count rises above the threshold, or the
  // threshold is lowered below the count, and not again until the count has
  // come back to the threshold.
  logic parked_above;
  logic parked_above_q;

  assign parked_above = (ControlFieldWidth'(trk_ras_parked_count) > parked_threshold_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_above_q <= 1'b0;
    end else begin
      parked_above_q <= parked_above;
    end
  end

  always_comb begin
    parked_error = '0;
    parked_error.valid = parked_above && !parked_above_q;
    parked_error.code = ERR_PARKED;
  end

  // Fence the stream of a line that a link reset lost
  // Its B was sent before the reset, so the fence is the only way to keep
  // later writes of the stream from becoming visible without it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_order_fence_set <= '0;
    end else begin
      ras_order_fence_set <= '0;
      if (trk_ras_error.valid && (trk_ras_error.code == ERR_LOST_LINE)) begin
        ras_order_fence_set[trk_ras_error.stream] <= 1'b1;
      end
    end
  end

  // Interrupt status
  logic [NumCodes-1:0] irq_status_q;
  logic [NumCodes-1:0] status_set;

  // Drop codes without a status bit
  // The two ECC bits follow the counts, so the uncorrectable log event, which
  // comes some cycles after its count, sets nothing of its own.
  always_comb begin
    status_set = code_seen & DefinedCodes & ~EccCodes;
    status_set[ERR_ECC_CORRECTED] = ecc_corrected_seen;
    status_set[ERR_ECC_UNCORRECTED] = ecc_uncorrected_seen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      if (apb_write && (apb_paddr == RegIrqStatus)) begin
        irq_status_q <= (irq_status_q & ~write_ones[NumCodes-1:0]) | status_set;
      end else if (|status_set) begin
        irq_status_q <= irq_status_q | status_set;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rim_irq <= 1'b0;
    end else begin
      rim_irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // First error and overflow
  logic       first_valid_q;
  err_code_e  first_code_q;
  stream_t    first_stream_q;
  trk_idx_t   first_idx_q;
  line_addr_t first_line_q;
  logic       overflow_q;
  logic       first_clear;
  logic       overflow_clear;

  assign first_clear = apb_write && (apb_paddr == RegFirstError) && first_error_ones.valid;
  assign overflow_clear = apb_write && (apb_paddr == RegErrorOverflow) && overflow_ones.overflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
    end else if (log_valid && (!first_valid_q || first_clear)) begin
      first_valid_q <= 1'b1;
    end else if (first_clear) begin
      first_valid_q <= 1'b0;
    end
  end

  // Reset the logged fields, which the register table gives as zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_code_q   <= ERR_NONE;
      first_stream_q <= '0;
      first_idx_q    <= '0;
      first_line_q   <= '0;
    end else if (log_valid && (!first_valid_q || first_clear)) begin
      first_code_q   <= log_event.code;
      first_stream_q <= log_event.stream;
      first_idx_q    <= log_event.idx;
      first_line_q   <= log_event.line_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else if ((log_valid && ((first_valid_q && !first_clear) || log_several)) ||
                 ecc_dropped_seen) begin
      overflow_q <= 1'b1;
    end else if (overflow_clear) begin
      overflow_q <= 1'b0;
    end
  end

  // Saturating counters, cleared by any write
  counter_t corrected_count_q;
  counter_t uncorrected_count_q;
  counter_t late_count_q;

  rim_ras_counter #(
      .Width      (CounterWidth),
      .AmountWidth(EccCountWidth)
  ) u_corrected_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear_in (apb_write && (apb_paddr == RegEccCorrected)),
      .amount_in(lbuf_ras_ecc_counts.corrected),
      .count_out(corrected_count_q)
  );

  rim_ras_counter #(
      .Width      (CounterWidth),
      .AmountWidth(EccCountWidth)
  ) u_uncorrected_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear_in (apb_write && (apb_paddr == RegEccUncorrected)),
      .amount_in(lbuf_ras_ecc_counts.uncorrected),
      .count_out(uncorrected_count_q)
  );

  rim_ras_counter #(
      .Width      (CounterWidth),
      .AmountWidth(1)
  ) u_late_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear_in (apb_write && (apb_paddr == RegLateResponses)),
      .amount_in(late_seen),
      .count_out(late_count_q)
  );

  // Fence clears
  logic        [2*ApbDataWidth-1:0] fenced_wide;
  stream_vec_t                      fence_clear;

  assign fenced_wide = (2 * ApbDataWidth)'(order_ras_fenced);

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      if (stream < ApbDataWidth) begin
        fence_clear[stream] = apb_write && (apb_paddr == RegFenceClearLow) &&
                              write_ones[stream%ApbDataWidth];
      end else begin
        fence_clear[stream] = apb_write && (apb_paddr == RegFenceClearHigh) &&
                              write_ones[stream%ApbDataWidth];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_order_fence_clear <= '0;
    end else begin
      ras_order_fence_clear <= fence_clear;
    end
  end

  // Read data
  addr_t            first_error_addr;
  reg_build_t       build_value;
  reg_status_t      status_value;
  reg_first_error_t first_error_value;

  assign first_error_addr = {first_line_q, {LineOffsetWidth{1'b0}}};

  assign build_value = '{
          beat_bytes: byte_field_t'(StrbWidth),
          streams: byte_field_t'(NumStreams),
          trackers: control_field_t'(NumTrackers)
      };

  assign status_value = '{
          reserved: '0,
          fenced: |order_ras_fenced,
          irq: rim_irq,
          link_state: link_ras_state
      };

  assign first_error_value = '{
          valid: first_valid_q,
          reserved_high: '0,
          stream: AxiStreamWidth'(first_stream_q),
          tracker: byte_field_t'(first_idx_q),
          reserved_low: '0,
          code: first_code_q
      };

  always_comb begin
    apb_prdata = '0;
    if (apb_read) begin
      unique case (apb_paddr)
        RegId: apb_prdata = BlockId;
        RegBuild: apb_prdata = build_value;
        RegControl: apb_prdata = control_value;
        RegStatus: apb_prdata = status_value;
        RegLinkControl: apb_prdata = ApbDataWidth'(drain_timeout_q);
        RegLinkStatus: apb_prdata = ApbDataWidth'(link_ras_state);
        RegIrqStatus: apb_prdata = ApbDataWidth'(irq_status_q);
        RegIrqEnable: apb_prdata = ApbDataWidth'(irq_enable_q);
        RegTimeoutBase: apb_prdata = ApbDataWidth'(timeout_base_q);
        RegParkedThreshold: apb_prdata = ApbDataWidth'(parked_threshold_q);
        RegParkedCount: apb_prdata = ApbDataWidth'(trk_ras_parked_count);
        RegFirstError: apb_prdata = first_error_value;
        RegFirstErrorAddrLow: apb_prdata = first_error_addr[ApbDataWidth-1:0];
        RegFirstErrorAddrHigh:
        apb_prdata = ApbDataWidth'(first_error_addr[AddrWidth-1:ApbDataWidth]);
        RegErrorOverflow: apb_prdata = reg_overflow_t'{reserved: '0, overflow: overflow_q};
        RegEccCorrected: apb_prdata = corrected_count_q;
        RegEccUncorrected: apb_prdata = uncorrected_count_q;
        RegLateResponses: apb_prdata = late_count_q;
        RegFenceLow: apb_prdata = fenced_wide[ApbDataWidth-1:0];
        RegFenceHigh: apb_prdata = fenced_wide[2*ApbDataWidth-1:ApbDataWidth];
        default: apb_prdata = '0;
      endcase
    end
  end

  assign apb_pslverr = apb_access && !apb_known;

  // Protection attributes are accepted and not checked
  logic unused_prot;

  assign unused_prot = ^apb_pprot;

endmodule
