// Register block checker

module rim_ras_checker
  import rim_pkg::*;
#(
    localparam int unsigned CounterWidth = ApbDataWidth,
    localparam int unsigned NumCodes = 1 << $bits(err_code_e)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           apb_psel,
    input logic                           apb_penable,
    input logic                           apb_pready,
    input logic                           apb_pslverr,
    input logic                           first_valid_q,
    input logic                           overflow_q,
    input logic                           log_valid,
    input logic                           log_several,
    input err_event_t                     log_event,
    input logic                           first_clear,
    input logic                           overflow_clear,
    input logic                           apb_write,
    input logic        [ApbAddrWidth-1:0] apb_paddr,
    input logic        [ApbDataWidth-1:0] apb_pwdata,
    input logic        [ApbStrbWidth-1:0] apb_pstrb,
    input ecc_counts_t                    lbuf_ras_ecc_counts,
    input logic                           ecc_clear_corrected,
    input logic                           ecc_clear_uncorrected,
    input logic        [CounterWidth-1:0] corrected_count_q,
    input logic        [CounterWidth-1:0] uncorrected_count_q,
    input logic        [CounterWidth-1:0] late_count_q,
    input logic                           late_seen,
    input logic                           late_clear,
    input logic                           rim_irq,
    input logic        [    NumCodes-1:0] irq_status_q,
    input logic        [    NumCodes-1:0] irq_enable_q,
    input stream_vec_t                    ras_order_fence_clear,
    input stream_vec_t                    order_ras_fenced,
    input logic                           trk_lost_valid,
    input stream_t                        trk_error_stream,
    input stream_vec_t                    ras_order_fence_set,
    input err_code_e                      first_code_q,
    input stream_t                        first_stream_q,
    input trk_idx_t                       first_idx_q,
    input line_addr_t                     first_line_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB4 protocol
  a_setup_first :
  assert property (apb_psel && !apb_penable |=> apb_psel && apb_penable);
  a_zero_wait :
  assert property ($past(rst_n) |-> apb_pready);
  a_error_in_access :
  assert property (apb_pslverr |-> apb_psel && apb_penable);

  // Logs
  a_log_first :
  assert property (log_valid |=> first_valid_q);

  logic ecc_dropped;

  assign ecc_dropped = (lbuf_ras_ecc_counts.dropped != '0);

  a_overflow_needs_log :
  assert property ($rose(overflow_q) |-> $past(log_valid || ecc_dropped));

  // Line buffer ECC counts
  a_ecc_dropped_overflow :
  assert property (ecc_dropped |=> overflow_q);
  a_ecc_corrected_status :
  assert property (lbuf_ras_ecc_counts.corrected != '0 |=> irq_status_q[ERR_ECC_CORRECTED]);
  a_ecc_uncorrected_status :
  assert property (lbuf_ras_ecc_counts.uncorrected != '0 |=> irq_status_q[ERR_ECC_UNCORRECTED]);

  // Add a count, saturating, or restart from it on a clear
  function automatic logic [CounterWidth-1:0] next_count(logic [CounterWidth-1:0] count,
                                                         ecc_count_t amount, logic clear);
    logic [CounterWidth:0] sum;
    sum = {1'b0, count} + (CounterWidth + 1)'(amount);
    if (clear) begin
      return CounterWidth'(amount);
    end
    return sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
  endfunction

  a_corrected_count :
  assert property (1'b1 |=> corrected_count_q == $past(
      next_count(corrected_count_q, lbuf_ras_ecc_counts.corrected, ecc_clear_corrected)
  ));
  a_uncorrected_count :
  assert property (1'b1 |=> uncorrected_count_q == $past(
      next_count(uncorrected_count_q, lbuf_ras_ecc_counts.uncorrected, ecc_clear_uncorrected)
  ));

  // Late responses are counted once per cycle, saturating, and a clear keeps
  // the count of its own cycle
  a_late_count :
  assert property (1'b1 |=> late_count_q == $past(
      next_count(late_count_q, ecc_count_t'(late_seen), late_clear)
  ));

  // First-error log
  // An empty log, or one cleared in the same cycle, takes the event of the
  // cycle, and every other logged event sets the overflow.
  logic log_taken;

  assign log_taken = log_valid && (!first_valid_q || first_clear);

  a_log_event_valid :
  assert property (log_valid |-> log_event.valid);
  a_log_capture :
  assert property (log_taken |=> first_code_q == $past(
      log_event.code
  ) && first_stream_q == $past(
      log_event.stream
  ) && first_idx_q == $past(
      log_event.idx
  ) && first_line_q == $past(
      log_event.line_addr
  ));
  a_log_kept :
  assert property (!log_taken |=> $stable(
      first_code_q
  ) && $stable(
      first_stream_q
  ) && $stable(
      first_idx_q
  ) && $stable(
      first_line_q
  ));
  a_log_clear :
  assert property (first_clear && !log_valid |=> !first_valid_q);
  a_overflow_set :
  assert property (log_valid && ((first_valid_q && !first_clear) || log_several) |=> overflow_q);
  a_overflow_clear :
  assert property (overflow_clear && !log_valid && !ecc_dropped |=> !overflow_q);

  // Fence clears
  // Each clear pulse follows an APB write of a one to the stream's bit of
  // RegFenceClearLow or RegFenceClearHigh with its byte strobe set.
  stream_vec_t fence_clear_expected;

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      fence_clear_expected[stream] = apb_write &&
          (apb_paddr == ((stream < ApbDataWidth) ? RegFenceClearLow : RegFenceClearHigh)) &&
          apb_pwdata[stream%ApbDataWidth] &&
          apb_pstrb[(stream%ApbDataWidth)/(ApbDataWidth/ApbStrbWidth)];
    end
  end

  a_fence_clear :
  assert property (1'b1 |=> ras_order_fence_clear == $past(fence_clear_expected));

  // Logged fields read zero from reset until the first log
  logic first_logged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_logged_q <= 1'b0;
    end else if (first_valid_q) begin
      first_logged_q <= 1'b1;
    end
  end

  a_first_fields_reset :
  assert property (!first_logged_q && !first_valid_q |->
                   first_code_q == ERR_NONE && first_stream_q == '0 && first_idx_q == '0 &&
                   first_line_q == '0);

  // Only the enables and status bits of defined codes are kept
  localparam logic [NumCodes-1:0] DefinedCodes =
      NumCodes'((1 << (int'(ERR_LOST_LINE) + 1)) - (1 << int'(ERR_AXI_PROTOCOL)));

  a_irq_enable_defined :
  assert property ((irq_enable_q & ~DefinedCodes) == '0);
  a_irq_status_defined :
  assert property ((irq_status_q & ~DefinedCodes) == '0);

  // Interrupt follows enabled status
  a_irq :
  assert property (rim_irq == $past(|(irq_status_q & irq_enable_q)));

  // A lost line fences its stream in the next cycle, and nothing else does
  a_lost_line_fence :
  assert property (trk_lost_valid |=> ras_order_fence_set[$past(trk_error_stream)]);
  a_fence_set_cause :
  assert property (ras_order_fence_set != '0 |-> $past(trk_lost_valid));

  // Clears only ask for fenced streams
  c_fence_clear :
  cover property (|(ras_order_fence_clear & order_ras_fenced));

endmodule

bind rim_ras rim_ras_checker u_rim_ras_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .first_valid_q        (first_valid_q),
    .overflow_q           (overflow_q),
    .log_valid            (log_valid),
    .log_several          (log_several),
    .log_event            (log_event),
    .first_clear          (first_clear),
    .overflow_clear       (overflow_clear),
    .apb_write            (apb_write),
    .apb_paddr            (apb_paddr),
    .apb_pwdata           (apb_pwdata),
    .apb_pstrb            (apb_pstrb),
    .lbuf_ras_ecc_counts  (lbuf_ras_ecc_counts),
    .ecc_clear_corrected  (apb_write && (apb_paddr == RegEccCorrected)),
    .ecc_clear_uncorrected(apb_write && (apb_paddr == RegEccUncorrected)),
    .corrected_count_q    (corrected_count_q),
    .uncorrected_count_q  (uncorrected_count_q),
    .late_count_q         (late_count_q),
    .late_seen            (late_seen),
    .late_clear           (apb_write && (apb_paddr == RegLateResponses)),
    .rim_irq              (rim_irq),
    .irq_status_q         (irq_status_q),
    .irq_enable_q         (irq_enable_q),
    .ras_order_fence_clear(ras_order_fence_clear),
    .order_ras_fenced     (order_ras_fenced),
    .trk_lost_valid       (trk_ras_error.valid && (trk_ras_error.code == ERR_LOST_LINE)),
    .trk_error_stream     (trk_ras_error.stream),
    .ras_order_fence_set  (ras_order_fence_set),
    .first_code_q         (first_code_q),
    .first_stream_q       (first_stream_q),
    .first_idx_q          (first_idx_q),
    .first_line_q         (first_line_q)
);
