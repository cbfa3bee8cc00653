// Reference of the error registers

// Expected error log, interrupt status and fences
// A test declares every error event that its stimulus causes, in the order
// the specification fixes, and the stream fences that follow. The model then
// gives the register values that software must read.
class rim_tb_ras_ref;
  bit [15:0] status_must;
  bit [15:0] status_may;
  bit [rim_pkg::NumStreams-1:0] fences;

  // First-error log
  bit first_valid;
  rim_pkg::err_code_e first_code;
  int first_stream;
  int first_tracker;
  rim_pkg::line_addr_t first_line;
  bit first_line_known;
  int unsigned logged;
  bit overflow_unknown;

  // ECC counters, compared only when a test asks for it
  bit check_ecc_counts;
  int unsigned ecc_corrected;
  int unsigned ecc_uncorrected;

  // Whether an event of this code fills the first-error log
  static function bit is_logged(rim_pkg::err_code_e code);
    return code != rim_pkg::ERR_ECC_CORRECTED && code != rim_pkg::ERR_LATE_RESPONSE;
  endfunction

  // Record an event the stimulus must cause
  // A stream or tracker of -1 leaves that field unchecked, and a line is
  // checked only when it is given.
  function void event_seen(rim_pkg::err_code_e code, int stream, int tracker,
                           rim_pkg::line_addr_t line_addr, bit line_known);
    status_must[code] = 1'b1;
    if (code == rim_pkg::ERR_ECC_CORRECTED) begin
      ecc_corrected++;
    end
    if (code == rim_pkg::ERR_ECC_UNCORRECTED) begin
      ecc_uncorrected++;
    end
    if (!is_logged(code)) begin
      return;
    end
    logged++;
    if (first_valid) begin
      return;
    end
    first_valid = 1'b1;
    first_code = code;
    first_stream = stream;
    first_tracker = tracker;
    first_line = line_addr;
    first_line_known = line_known;
  endfunction

  // Allow an event whose occurrence the specification leaves open
  function void allow(rim_pkg::err_code_e code);
    status_may[code] = 1'b1;
    if (is_logged(code)) begin
      overflow_unknown = 1'b1;
    end
  endfunction

  function void fence(int unsigned stream);
    fences[stream] = 1'b1;
  endfunction

  function void unfence(int unsigned stream);
    fences[stream] = 1'b0;
  endfunction

  // Software clears the status bits and the log
  function void clear_log();
    status_must = '0;
    status_may = '0;
    first_valid = 1'b0;
    logged = 0;
    overflow_unknown = 1'b0;
  endfunction

  // Queue APB reads that compare every register of the model
  function void check(rim_tb_apb apb, string when);
    logic [31:0] value;
    logic [31:0] mask;

    // Interrupt status, exactly the required bits plus any allowed ones
    mask = ~32'(status_may);
    mask[0] = 1'b0;
    mask[31:14] = '0;
    void'(apb.read_check(rim_pkg::RegIrqStatus, 32'(status_must), mask, {"RegIrqStatus ", when}));

    // First-error log
    value = '0;
    mask  = 32'h8000_0000;
    if (first_valid) begin
      value[31]  = 1'b1;
      value[3:0] = first_code;
      mask[3:0]  = '1;
      if (first_stream >= 0) begin
        value[21:16] = 6'(first_stream);
        mask[21:16]  = '1;
      end
      if (first_tracker >= 0) begin
        value[15:8] = 8'(first_tracker);
        mask[15:8]  = '1;
      end
    end
    void'(apb.read_check(rim_pkg::RegFirstError, value, mask, {"RegFirstError ", when}));
    if (first_valid && first_line_known) begin
      void'(apb.read_check(
          rim_pkg::RegFirstErrorAddrLow,
          32'({
            first_line, 6'b0
          }),
          '1,
          {
            "RegFirstErrorAddrLow ", when
          }
      ));
      void'(apb.read_check(
          rim_pkg::RegFirstErrorAddrHigh,
          32'({first_line, 6'b0} >> 32),
          32'h0000_FFFF,
          {
            "RegFirstErrorAddrHigh ", when
          }
      ));
    end
    if (!overflow_unknown) begin
      void'(apb.read_check(rim_pkg::RegErrorOverflow, 32'(logged > 1), 32'h1,
                           {"RegErrorOverflow ", when}));
    end

    // ECC counters
    if (check_ecc_counts) begin
      void'(apb.read_check(
          rim_pkg::RegEccCorrected, 32'(ecc_corrected), '1, {"RegEccCorrected ", when}
      ));
      void'(apb.read_check(
          rim_pkg::RegEccUncorrected, 32'(ecc_uncorrected), '1, {"RegEccUncorrected ", when}
      ));
    end

    // Fences and the summary bit
    value = '0;
    for (int s = 0; s < rim_pkg::NumStreams && s < 32; s++) begin
      value[s] = fences[s];
    end
    void'(apb.read_check(rim_pkg::RegFenceLow, value, '1, {"RegFenceLow ", when}));
    value = '0;
    for (int s = 32; s < rim_pkg::NumStreams; s++) begin
      value[s-32] = fences[s];
    end
    void'(apb.read_check(rim_pkg::RegFenceHigh, value, '1, {"RegFenceHigh ", when}));
    value = '0;
    value[4] = fences != '0;
    void'(apb.read_check(rim_pkg::RegStatus, value, 32'h10, {"RegStatus.fenced ", when}));
  endfunction
endclass
