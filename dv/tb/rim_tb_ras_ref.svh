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
  bit overflow;
  bit overflow_unknown;

  // Trackers that may fill the log when the order between them is free
  int first_tracker_choices[$];

  // ECC counters, compared only when a test asks for it
  bit check_ecc_counts;
  int unsigned ecc_corrected;
  int unsigned ecc_uncorrected;

  // Uncorrectable events of the line buffer waiting for the log, per bank
  localparam int unsigned EccQueueDepth = 4;
  int ecc_waiting[rim_pkg::NumBanks][$];
  int unsigned ecc_dropped;

  // Whether an event of this code fills the first-error log
  static function bit is_logged(rim_pkg::err_code_e code);
    return code != rim_pkg::ERR_ECC_CORRECTED && code != rim_pkg::ERR_LATE_RESPONSE;
  endfunction

  // Add to a counter that saturates at all ones
  static function int unsigned saturating_add(int unsigned count, int unsigned amount);
    longint unsigned sum;
    sum = longint'(count) + longint'(amount);
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : int'(sum);
  endfunction

  // Record an event the stimulus must cause
  // A stream or tracker of -1 leaves that field unchecked, and a line is
  // checked only when it is given. An ECC event stands for one row read in
  // a cycle of its own, as row_reads() gives it.
  function void event_seen(rim_pkg::err_code_e code, int stream, int tracker,
                           rim_pkg::line_addr_t line_addr, bit line_known);
    int trackers[rim_pkg::NumBanks][$];
    int unsigned bank;
    if (code == rim_pkg::ERR_ECC_CORRECTED) begin
      row_reads(1, trackers);
      return;
    end
    if (code == rim_pkg::ERR_ECC_UNCORRECTED) begin
      bank = 0;
      if (tracker >= 0) begin
        bank = tracker % rim_pkg::NumBanks;
      end
      trackers[bank].push_back(tracker);
      row_reads(0, trackers);
      drain_ecc();
      return;
    end
    status_must[code] = 1'b1;
    if (!is_logged(code)) begin
      return;
    end
    log_event(code, stream, tracker, line_addr, line_known);
  endfunction

  // Fill the first-error log or set the overflow
  function void log_event(rim_pkg::err_code_e code, int stream, int tracker,
                          rim_pkg::line_addr_t line_addr, bit line_known);
    logged++;
    if (first_valid) begin
      overflow = 1'b1;
      return;
    end
    first_valid = 1'b1;
    first_code = code;
    first_stream = stream;
    first_tracker = tracker;
    first_line = line_addr;
    first_line_known = line_known;
  endfunction

  // Row reads of one cycle that found errors
  // Each cycle counts its row reads with a corrected error and those with an
  // uncorrectable error, a read with both kinds once in each. Every
  // uncorrectable read queues its tracker in its bank's queue, and one that
  // finds the queue full is dropped and sets the overflow. The log then takes
  // one waiting event. A test calls this every cycle while reads may find
  // errors, so that the queues drain at the rate of the log.
  function void row_reads(int unsigned corrected, int uncorrectable[rim_pkg::NumBanks][$]);
    int unsigned found;
    found = 0;
    if (corrected != 0) begin
      status_must[rim_pkg::ERR_ECC_CORRECTED] = 1'b1;
      ecc_corrected = saturating_add(ecc_corrected, corrected);
    end
    for (int unsigned bank = 0; bank < rim_pkg::NumBanks; bank++) begin
      foreach (uncorrectable[bank][i]) begin
        found++;
        if (ecc_waiting[bank].size() == EccQueueDepth) begin
          ecc_dropped++;
          overflow = 1'b1;
        end else begin
          ecc_waiting[bank].push_back(uncorrectable[bank][i]);
        end
      end
    end
    if (found != 0) begin
      status_must[rim_pkg::ERR_ECC_UNCORRECTED] = 1'b1;
      ecc_uncorrected = saturating_add(ecc_uncorrected, found);
    end
    log_waiting_event();
  endfunction

  // Move one waiting uncorrectable event into the log
  // Which bank goes first is free (error events in the line buffer chapter).
  // The model takes the lower bank, and while the log is empty it accepts the
  // head of every bank as the logged tracker. Every later event sets the
  // overflow whether it is logged or dropped, so the order changes nothing
  // else that software can read.
  function void log_waiting_event();
    int heads [$];
    int taken;
    for (int unsigned bank = 0; bank < rim_pkg::NumBanks; bank++) begin
      if (ecc_waiting[bank].size() != 0) begin
        heads.push_back(ecc_waiting[bank][0]);
      end
    end
    if (heads.size() == 0) begin
      return;
    end
    for (int unsigned bank = 0; bank < rim_pkg::NumBanks; bank++) begin
      if (ecc_waiting[bank].size() != 0) begin
        taken = ecc_waiting[bank].pop_front();
        break;
      end
    end
    if (!first_valid && heads.size() > 1) begin
      first_tracker_choices = heads;
      log_event(rim_pkg::ERR_ECC_UNCORRECTED, 0, -1, '0, 1'b1);
      return;
    end
    log_event(rim_pkg::ERR_ECC_UNCORRECTED, 0, taken, '0, 1'b1);
  endfunction

  // Let the log take every waiting event
  function void drain_ecc();
    int none[rim_pkg::NumBanks][$];
    while (ecc_events_waiting() != 0) begin
      row_reads(0, none);
    end
  endfunction

  function int unsigned ecc_events_waiting();
    int unsigned waiting;
    waiting = 0;
    for (int unsigned bank = 0; bank < rim_pkg::NumBanks; bank++) begin
      waiting += ecc_waiting[bank].size();
    end
    return waiting;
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
    status_may  = '0;
    first_valid = 1'b0;
    first_tracker_choices.delete();
    logged = 0;
    overflow = 1'b0;
    overflow_unknown = 1'b0;
  endfunction

  // Queue APB reads that compare every register of the model
  function void check(rim_tb_apb apb, string when);
    logic [31:0] value;
    logic [31:0] mask;
    rim_tb_apb_op op;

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
    op = apb.read_check(rim_pkg::RegFirstError, value, mask, {"RegFirstError ", when});
    if (first_valid && first_tracker < 0 && first_tracker_choices.size() != 0) begin
      op.choice_mask = 32'h0000_FF00;
      foreach (first_tracker_choices[i]) begin
        op.choices.push_back(32'(first_tracker_choices[i]) << 8);
      end
    end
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
      void'(apb.read_check(rim_pkg::RegErrorOverflow, 32'(overflow), 32'h1,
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
