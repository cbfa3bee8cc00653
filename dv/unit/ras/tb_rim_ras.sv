// Register block testbench

module tb_rim_ras;

  localparam longint unsigned WatchdogCycles = 64'd100_000;

  import rim_pkg::*;
  import rim_common_tb_pkg::*;

  // Register map and reset values of the register chapter
  localparam logic [11:0] OffsetId = 12'h000;
  localparam logic [11:0] OffsetBuild = 12'h004;
  localparam logic [11:0] OffsetControl = 12'h008;
  localparam logic [11:0] OffsetStatus = 12'h00C;
  localparam logic [11:0] OffsetLinkControl = 12'h010;
  localparam logic [11:0] OffsetLinkStatus = 12'h014;
  localparam logic [11:0] OffsetIrqStatus = 12'h018;
  localparam logic [11:0] OffsetIrqEnable = 12'h01C;
  localparam logic [11:0] OffsetTimeoutBase = 12'h020;
  localparam logic [11:0] OffsetParkedThreshold = 12'h024;
  localparam logic [11:0] OffsetParkedCount = 12'h028;
  localparam logic [11:0] OffsetFirstError = 12'h030;
  localparam logic [11:0] OffsetFirstAddrLow = 12'h034;
  localparam logic [11:0] OffsetFirstAddrHigh = 12'h038;
  localparam logic [11:0] OffsetOverflow = 12'h03C;
  localparam logic [11:0] OffsetEccCorrected = 12'h040;
  localparam logic [11:0] OffsetEccUncorrected = 12'h044;
  localparam logic [11:0] OffsetLateResponses = 12'h048;
  localparam logic [11:0] OffsetFenceLow = 12'h050;
  localparam logic [11:0] OffsetFenceHigh = 12'h054;
  localparam logic [11:0] OffsetFenceClearLow = 12'h058;
  localparam logic [11:0] OffsetFenceClearHigh = 12'h05C;
  localparam int NumOffsets = 22;
  localparam logic [11:0] Offsets[NumOffsets] = '{
      OffsetId,
      OffsetBuild,
      OffsetControl,
      OffsetStatus,
      OffsetLinkControl,
      OffsetLinkStatus,
      OffsetIrqStatus,
      OffsetIrqEnable,
      OffsetTimeoutBase,
      OffsetParkedThreshold,
      OffsetParkedCount,
      OffsetFirstError,
      OffsetFirstAddrLow,
      OffsetFirstAddrHigh,
      OffsetOverflow,
      OffsetEccCorrected,
      OffsetEccUncorrected,
      OffsetLateResponses,
      OffsetFenceLow,
      OffsetFenceHigh,
      OffsetFenceClearLow,
      OffsetFenceClearHigh
  };

  localparam logic [31:0] ExpectedId = 32'h5249_4D31;
  localparam logic [15:0] ResetDrainTimeout = 16'h0040;
  localparam logic [15:0] ResetTimeoutBase = 16'h0400;
  localparam logic [31:0] ExpectedBuild = IsLarge ? 32'h4040_0100 : 32'h2010_0040;
  localparam logic [15:0] EventBits = 16'h3FFE;
  localparam int CodeCorrected = 7;
  localparam int CodeUncorrected = 8;
  localparam int CodeLate = 11;
  localparam int CodeParked = 12;
  localparam int NumSources = 5;
  localparam int SourceParity = 0;
  localparam int SourceProtocol = 1;
  localparam int SourceTracker = 2;

  // A lost line fences its stream within the fence target of the performance table
  localparam longint FenceBound = 32;

  logic                 clk;
  logic                 rst_n;

  // APB
  logic                 apb_psel;
  logic                 apb_penable;
  logic                 apb_pwrite;
  logic          [11:0] apb_paddr;
  logic          [31:0] apb_pwdata;
  logic          [ 3:0] apb_pstrb;
  logic          [ 2:0] apb_pprot;
  logic                 apb_pready;
  logic          [31:0] apb_prdata;
  logic                 apb_pslverr;
  logic                 rim_irq;

  // Error sources, in the order of the log priority
  err_event_t           source_event          [NumSources];
  ecc_counts_t          ecc_counts;
  link_control_t        ras_link_control;
  link_state_e          link_state;
  logic          [15:0] ras_trk_timeout_base;
  trk_count_t           parked_count;
  stream_vec_t          order_ras_fenced;
  stream_vec_t          ras_order_fence_clear;
  stream_vec_t          ras_order_fence_set;

  rim_ras u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_pready             (apb_pready),
      .apb_prdata             (apb_prdata),
      .apb_pslverr            (apb_pslverr),
      .rim_irq                (rim_irq),
      .axi_ras_error          (source_event[4]),
      .trk_ras_error          (source_event[2]),
      .lbuf_ras_error         (source_event[3]),
      .lbuf_ras_ecc_counts    (ecc_counts),
      .link_ras_parity_error  (source_event[0]),
      .link_ras_protocol_error(source_event[1]),
      .ras_link_control       (ras_link_control),
      .link_ras_state         (link_state),
      .ras_trk_timeout_base   (ras_trk_timeout_base),
      .trk_ras_parked_count   (parked_count),
      .order_ras_fenced       (order_ras_fenced),
      .ras_order_fence_clear  (ras_order_fence_clear),
      .ras_order_fence_set    (ras_order_fence_set)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  //--------------------------------------------------------------------------
  // Register model
  //--------------------------------------------------------------------------

  // Model state
  logic               m_hold_down;
  logic               m_drain_request;
  logic        [15:0] m_drain_timeout;
  logic        [15:0] m_timeout_base;
  logic        [15:0] m_parked_threshold;
  logic               m_parked_above;
  logic        [15:0] m_irq_enable;
  logic        [15:0] m_irq_status;
  logic               m_irq;
  logic               m_first_valid;
  logic        [ 3:0] m_first_code;
  logic        [ 7:0] m_first_idx;
  logic        [ 5:0] m_first_stream;
  logic        [47:0] m_first_addr;
  logic               m_overflow;
  logic        [31:0] m_count            [         3];
  stream_vec_t        m_clear_pending;
  logic               m_out_of_reset;

  // Fence model
  // A lost line of rim_trk must fence its stream through rim_ras, because its
  // order entry has long popped. A write timeout fences its stream anyway, so
  // rim_ras may pass it on. No other event may set a fence, since an NDERR on
  // the Comp of an Evict has no effect beyond its log entry.
  longint             m_lost_pending     [NumStreams] [$];
  longint             m_fence_cause      [NumStreams];
  bit                 follow_fences;
  bit                 check_first_fields;

  string              test_name;
  int unsigned        seed;
  rim_random          random;
  longint             cycle;
  int                 reads_checked;
  int                 writes_done;
  int                 events_sent;
  int                 slverr_seen;
  int                 irq_rises;
  int                 clears_seen;
  int                 fence_sets_seen;
  int                 lost_lines_sent;
  longint             fence_latency_max;
  int                 parked_events;
  longint             ecc_cycles;

  function automatic bit is_known(logic [11:0] offset);
    foreach (Offsets[i]) if (Offsets[i] == offset) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] strobe_ones(logic [31:0] data, logic [3:0] strobe);
    logic [31:0] ones;
    for (int b = 0; b < 4; b++) ones[8*b+:8] = strobe[b] ? data[8*b+:8] : 8'h00;
    return ones;
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old_value, logic [31:0] data,
                                               logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old_value[8*b+:8];
    return merged;
  endfunction

  // Expected read data of a register
  function automatic logic [31:0] model_read(logic [11:0] offset);
    logic [63:0] fenced;
    fenced = 64'(order_ras_fenced);
    unique case (offset)
      OffsetId: return ExpectedId;
      OffsetBuild: return ExpectedBuild;
      OffsetControl: return {30'd0, m_drain_request, m_hold_down};
      OffsetStatus: return {27'd0, |order_ras_fenced, m_irq, 3'(link_state)};
      OffsetLinkControl: return {16'd0, m_drain_timeout};
      OffsetLinkStatus: return {29'd0, 3'(link_state)};
      OffsetIrqStatus: return {16'd0, m_irq_status};
      OffsetIrqEnable: return {16'd0, m_irq_enable};
      OffsetTimeoutBase: return {16'd0, m_timeout_base};
      OffsetParkedThreshold: return {16'd0, m_parked_threshold};
      OffsetParkedCount: return 32'(parked_count);
      OffsetFirstError:
      return {m_first_valid, 9'd0, m_first_stream, m_first_idx, 4'd0, m_first_code};
      OffsetFirstAddrLow: return m_first_addr[31:0];
      OffsetFirstAddrHigh: return {16'd0, m_first_addr[47:32]};
      OffsetOverflow: return {31'd0, m_overflow};
      OffsetEccCorrected: return m_count[0];
      OffsetEccUncorrected: return m_count[1];
      OffsetLateResponses: return m_count[2];
      OffsetFenceLow: return fenced[31:0];
      OffsetFenceHigh: return fenced[63:32];
      default: return 32'd0;
    endcase
  endfunction

  // Reset values of the register table
  task automatic model_reset();
    m_hold_down = 1'b0;
    m_drain_request = 1'b0;
    m_drain_timeout = ResetDrainTimeout;
    m_timeout_base = ResetTimeoutBase;
    m_parked_threshold = '0;
    m_parked_above = 1'b0;
    m_irq_enable = '0;
    m_irq_status = '0;
    m_irq = 1'b0;
    m_first_valid = 1'b0;
    m_first_code = '0;
    m_first_idx = '0;
    m_first_stream = '0;
    m_first_addr = '0;
    m_overflow = 1'b0;
    foreach (m_count[i]) begin
      m_count[i] = '0;
    end
    m_clear_pending = '0;
    m_out_of_reset  = 1'b0;
    foreach (m_lost_pending[s]) m_lost_pending[s].delete();
    foreach (m_fence_cause[s]) m_fence_cause[s] = -FenceBound - 1;
  endtask

  // Compare one cycle's outputs with the model, then advance the model
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      logic               access;
      logic               write;
      logic        [31:0] ones;
      logic        [31:0] expected;
      logic        [15:0] seen;
      int                 logged;
      int                 first_source;
      int unsigned        count_amount [3];
      logic               parked_above;
      err_event_t         first_event;

      cycle++;
      access = apb_psel && apb_penable && apb_pready;

      // Outputs of this cycle
      if (m_out_of_reset && apb_psel && apb_penable) begin
        rim_check::check(apb_pready, $sformatf("cycle %0d: PREADY low in an access phase", cycle));
      end
      rim_check::check(rim_irq == m_irq, $sformatf(
                       "cycle %0d: rim_irq %0b, expected %0b", cycle, rim_irq, m_irq));
      rim_check::check(
          ras_link_control.hold_down == m_hold_down &&
                           ras_link_control.drain_request == m_drain_request &&
                           ras_link_control.drain_timeout == m_drain_timeout,
          $sformatf("cycle %0d: link control %p", cycle, ras_link_control));
      rim_check::check(
          ras_trk_timeout_base == m_timeout_base, $sformatf(
          "cycle %0d: timeout base %h, expected %h", cycle, ras_trk_timeout_base, m_timeout_base));
      rim_check::check(
          ras_order_fence_clear == m_clear_pending, $sformatf(
          "cycle %0d: fence clear %h, expected %h", cycle, ras_order_fence_clear, m_clear_pending));
      if (ras_order_fence_clear != '0) clears_seen++;

      // Fence sets of this cycle
      for (int s = 0; s < NumStreams; s++) begin
        if (ras_order_fence_set[s]) begin
          fence_sets_seen++;
          rim_check::check(
              cycle - m_fence_cause[s] <= FenceBound, $sformatf(
              "cycle %0d: fence set of stream %0d without a lost line or write timeout", cycle, s));
          while (m_lost_pending[s].size() != 0) begin
            longint latency;
            latency = cycle - m_lost_pending[s].pop_front();
            if (latency > fence_latency_max) fence_latency_max = latency;
          end
        end else if (m_lost_pending[s].size() != 0) begin
          longint lost_cycle;
          lost_cycle = m_lost_pending[s][0];
          rim_check::check(cycle - lost_cycle < FenceBound, $sformatf(
                           "cycle %0d: lost line of stream %0d at cycle %0d not fenced in %0d cycles",
                           cycle,
                           s,
                           lost_cycle,
                           FenceBound
                           ));
          // Check a clear from an APB write made after the log showed the lost line
          rim_check::check(!ras_order_fence_clear[s] || (cycle - 1 < lost_cycle + 2), $sformatf(
                           "cycle %0d: clear of stream %0d came before the fence of its lost line at cycle %0d",
                           cycle,
                           s,
                           lost_cycle
                           ));
          if (cycle - lost_cycle >= FenceBound) m_lost_pending[s].delete();
        end
      end
      if (access) begin
        rim_check::check(apb_pslverr == !is_known(apb_paddr), $sformatf(
                         "cycle %0d: PSLVERR %0b at offset %h", cycle, apb_pslverr, apb_paddr));
        if (apb_pslverr) slverr_seen++;
        if (!apb_pwrite) begin
          expected = model_read(apb_paddr);
          if ((apb_paddr == OffsetFirstError) && !m_first_valid && !check_first_fields) begin
            expected[30:0] = apb_prdata[30:0];
          end
          if (((apb_paddr == OffsetFirstAddrLow) || (apb_paddr == OffsetFirstAddrHigh)) &&
              !m_first_valid && !check_first_fields) begin
            expected = apb_prdata;
          end
          rim_check::check(
              apb_prdata == expected, $sformatf(
              "cycle %0d: read of %h gave %h, expected %h", cycle, apb_paddr, apb_prdata, expected
              ));
          reads_checked++;
        end
      end else begin
        rim_check::check(!apb_pslverr, $sformatf("cycle %0d: PSLVERR outside an access", cycle));
      end

      // Events of this cycle
      seen = '0;
      logged = 0;
      first_source = -1;
      count_amount = '{default: 0};
      for (int s = 0; s < NumSources; s++) begin
        if (source_event[s].valid) begin
          int code;
          code = int'(source_event[s].code);
          // The ECC status bits follow the counts alone
          if (code != CodeCorrected && code != CodeUncorrected) seen[code] = 1'b1;
          if (code == CodeLate) count_amount[2] = 1;
          if (code != CodeCorrected && code != CodeLate && code != 0) begin
            logged++;
            if (first_source < 0) first_source = s;
          end
        end
      end
      first_event = (first_source >= 0) ? source_event[first_source] : '0;

      // Events that fence a stream
      for (int s = 0; s < NumSources; s++) begin
        if (source_event[s].valid && (int'(source_event[s].stream) < NumStreams)) begin
          int stream;
          stream = int'(source_event[s].stream);
          if (source_event[s].code == ERR_LOST_LINE) m_fence_cause[stream] = cycle;
          if ((s == SourceTracker) && (source_event[s].code == ERR_WRITE_TIMEOUT)) begin
            m_fence_cause[stream] = cycle;
          end
          if ((s == SourceTracker) && (source_event[s].code == ERR_LOST_LINE)) begin
            m_lost_pending[stream].push_back(cycle);
            lost_lines_sent++;
          end
        end
      end

      // Line buffer ECC counts of row reads
      count_amount[0] = int'(ecc_counts.corrected);
      count_amount[1] = int'(ecc_counts.uncorrected);
      if (ecc_counts.corrected != '0) seen[CodeCorrected] = 1'b1;
      if (ecc_counts.uncorrected != '0) seen[CodeUncorrected] = 1'b1;
      if ((ecc_counts.corrected != '0) || (ecc_counts.uncorrected != '0)) ecc_cycles++;

      // Parked count rising above the threshold, logged after every source
      parked_above = (16'(parked_count) > m_parked_threshold);
      if (parked_above && !m_parked_above) begin
        seen[CodeParked] = 1'b1;
        logged++;
        if (first_source < 0) begin
          first_source = NumSources;
          first_event = '0;
          first_event.code = err_code_e'(CodeParked);
        end
        parked_events++;
      end
      m_parked_above = parked_above;

      write = access && apb_pwrite && is_known(apb_paddr);
      ones = strobe_ones(apb_pwdata, apb_pstrb);

      // Fence clears reach rim_order in the next cycle
      m_clear_pending = '0;
      if (write && apb_paddr == OffsetFenceClearLow) begin
        for (int s = 0; s < NumStreams && s < 32; s++) m_clear_pending[s] = ones[s];
      end
      if (write && apb_paddr == OffsetFenceClearHigh) begin
        for (int s = 32; s < NumStreams; s++) m_clear_pending[s] = ones[s-32];
      end

      // Interrupt follows the status and enables of this cycle
      m_irq = |(m_irq_status & m_irq_enable);

      // Status bits
      if (write && apb_paddr == OffsetIrqStatus) begin
        m_irq_status = m_irq_status & ~ones[15:0] & EventBits;
      end
      m_irq_status = m_irq_status | (seen & EventBits);

      // First-error log and overflow
      begin
        logic first_clear;
        logic overflow_clear;
        first_clear = write && apb_paddr == OffsetFirstError && ones[31];
        overflow_clear = write && apb_paddr == OffsetOverflow && ones[0];
        if (overflow_clear) m_overflow = 1'b0;
        if (logged > 1 || (logged > 0 && m_first_valid && !first_clear)) m_overflow = 1'b1;
        if (ecc_counts.dropped != '0) m_overflow = 1'b1;
        if (first_clear) m_first_valid = 1'b0;
        if (logged > 0 && !m_first_valid) begin
          m_first_valid  = 1'b1;
          m_first_code   = first_event.code;
          m_first_idx    = 8'(first_event.idx);
          m_first_stream = 6'(first_event.stream);
          m_first_addr   = {first_event.line_addr, 6'd0};
        end
      end

      // Counters, cleared by any write
      // A write keeps the amount of its own cycle, and the sum stops at all ones.
      for (int i = 0; i < 3; i++) begin
        logic [11:0] offset;
        offset = (i == 0) ? OffsetEccCorrected : ((i == 1) ? OffsetEccUncorrected :
                                                              OffsetLateResponses);
        if (write && apb_paddr == offset) begin
          m_count[i] = 32'(count_amount[i]);
        end else begin
          longint unsigned sum;
          sum = longint'(m_count[i]) + longint'(count_amount[i]);
          m_count[i] = (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
        end
      end

      // Control registers
      if (write && apb_paddr == OffsetControl) begin
        if (apb_pstrb[0]) m_hold_down = apb_pwdata[0];
      end
      if (write && apb_paddr == OffsetControl && ones[1]) begin
        m_drain_request = 1'b1;
      end else if (link_state == LINK_DRAIN) begin
        m_drain_request = 1'b0;
      end
      if (write && apb_paddr == OffsetLinkControl) begin
        m_drain_timeout = strobe_merge({16'd0, m_drain_timeout}, apb_pwdata, apb_pstrb) [15:0];
      end
      if (write && apb_paddr == OffsetTimeoutBase) begin
        m_timeout_base = strobe_merge({16'd0, m_timeout_base}, apb_pwdata, apb_pstrb) [15:0];
      end
      if (write && apb_paddr == OffsetParkedThreshold) begin
        m_parked_threshold =
            strobe_merge({16'd0, m_parked_threshold}, apb_pwdata, apb_pstrb) [15:0];
      end
      if (write && apb_paddr == OffsetIrqEnable) begin
        m_irq_enable = strobe_merge({16'd0, m_irq_enable}, apb_pwdata, apb_pstrb) [15:0] &
            EventBits;
      end
      if (rim_irq === 1'b0 && m_irq) irq_rises++;
      m_out_of_reset = 1'b1;
    end
  end

  //--------------------------------------------------------------------------
  // Drivers
  //--------------------------------------------------------------------------

  // Apply a reset and clear the drivers
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    foreach (source_event[s]) source_event[s] = '0;
    ecc_counts = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One APB transfer, driven at falling edges
  task automatic apb_transfer(input logic write, input logic [11:0] offset, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] read_data,
                              output logic error);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = offset;
    apb_pwdata = write ? data : 32'(random.next64());
    apb_pstrb = write ? strobe : 4'h0;
    apb_pprot = 3'(random.below(8));
    @(negedge clk);
    apb_penable = 1'b1;
    do begin
      @(posedge clk);
      read_data = apb_prdata;
      error = apb_pslverr;
    end while (!apb_pready);
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    if (write) writes_done++;
  endtask

  task automatic apb_write(logic [11:0] offset, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] unused_data;
    logic        unused_error;
    apb_transfer(1'b1, offset, data, strobe, unused_data, unused_error);
  endtask

  task automatic apb_read(input logic [11:0] offset, output logic [31:0] data);
    logic error;
    apb_transfer(1'b0, offset, '0, 4'h0, data, error);
  endtask

  // Read a register; the monitor compares it with the model
  task automatic apb_check(logic [11:0] offset);
    logic [31:0] data;
    apb_read(offset, data);
  endtask

  // Read a register and compare it with a value given by the test
  task automatic apb_expect(logic [11:0] offset, logic [31:0] value, string what);
    logic [31:0] data;
    apb_read(offset, data);
    rim_check::check(data == value, $sformatf("%s: read %h, expected %h", what, data, value));
  endtask

  function automatic err_event_t make_event(int code);
    err_event_t event_value;
    event_value.valid = 1'b1;
    event_value.code = err_code_e'(code);
    event_value.stream = stream_t'(random.below(NumStreams));
    event_value.idx = trk_idx_t'(random.below(NumTrackers));
    event_value.line_addr = line_addr_t'(random.next64());
    return event_value;
  endfunction

  // Send events in one cycle
  task automatic send_events(err_event_t events[NumSources]);
    @(negedge clk);
    foreach (events[s]) begin
      source_event[s] = events[s];
      if (events[s].valid) events_sent++;
    end
    @(negedge clk);
    foreach (source_event[s]) source_event[s] = '0;
  endtask

  task automatic send_one(int source, int code);
    err_event_t events[NumSources];
    foreach (events[s]) events[s] = '0;
    events[source] = make_event(code);
    send_events(events);
  endtask

  // Drive the line buffer's ECC counts for one cycle
  task automatic send_counts(int corrected, int uncorrected, int dropped = 0);
    @(negedge clk);
    ecc_counts.corrected = ecc_count_t'(corrected);
    ecc_counts.uncorrected = ecc_count_t'(uncorrected);
    ecc_counts.dropped = ecc_count_t'(dropped);
    @(negedge clk);
    ecc_counts = '0;
  endtask

  function automatic ecc_counts_t random_counts();
    ecc_counts_t counts;
    counts.corrected = ecc_count_t'(random.below(NumBanks + 1));
    counts.uncorrected = ecc_count_t'(random.below(NumBanks + 1));
    counts.dropped = ecc_count_t'(random.below(int'(counts.uncorrected) + 1));
    return counts;
  endfunction

  // Random background: events, counts, fences and link states
  bit background_on;

  always @(negedge clk) begin
    if (background_on) begin
      foreach (source_event[s]) begin
        if (random.chance(4)) begin
          source_event[s] = make_event(1 + random.below(13));
          events_sent++;
        end else begin
          source_event[s] = '0;
          source_event[s].code = err_code_e'(random.below(16));
        end
      end
      ecc_counts = random.chance(25) ? random_counts() : '0;
      if (random.chance(5)) order_ras_fenced = stream_vec_t'(random.next64());
      if (random.chance(5)) parked_count = trk_count_t'(random.below(NumTrackers + 1));
      if (random.chance(3)) link_state = link_state_e'(random.below(6));
    end
  end

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  // Reset values, also with an access in the first cycle after reset
  task automatic test_reset_values();
    $display("[%0d] reset_values: reading every register", cycle);
    check_first_fields = 1'b1;
    apb_expect(OffsetId, ExpectedId, "RegId");
    apb_expect(OffsetBuild, ExpectedBuild, "RegBuild");
    apb_expect(OffsetControl, 32'd0, "RegControl reset");
    apb_expect(OffsetStatus, 32'd0, "RegStatus reset");
    apb_expect(OffsetLinkControl, 32'h40, "RegLinkControl reset");
    apb_expect(OffsetLinkStatus, 32'd0, "RegLinkStatus reset");
    apb_expect(OffsetIrqStatus, 32'd0, "RegIrqStatus reset");
    apb_expect(OffsetIrqEnable, 32'd0, "RegIrqEnable reset");
    apb_expect(OffsetTimeoutBase, 32'h400, "RegTimeoutBase reset");
    apb_expect(OffsetParkedThreshold, 32'd0, "RegParkedThreshold reset");
    apb_expect(OffsetParkedCount, 32'd0, "RegParkedCount with no tracker parked");
    apb_expect(OffsetFirstError, 32'd0, "RegFirstError reset");
    apb_expect(OffsetFirstAddrLow, 32'd0, "RegFirstErrorAddrLow reset");
    apb_expect(OffsetFirstAddrHigh, 32'd0, "RegFirstErrorAddrHigh reset");
    apb_expect(OffsetOverflow, 32'd0, "RegErrorOverflow reset");
    apb_expect(OffsetEccCorrected, 32'd0, "RegEccCorrected reset");
    apb_expect(OffsetEccUncorrected, 32'd0, "RegEccUncorrected reset");
    apb_expect(OffsetLateResponses, 32'd0, "RegLateResponses reset");
    apb_expect(OffsetFenceLow, 32'd0, "RegFenceLow reset");
    apb_expect(OffsetFenceHigh, 32'd0, "RegFenceHigh reset");
    apb_expect(OffsetFenceClearLow, 32'd0, "RegFenceClearLow reads zero");
    apb_expect(OffsetFenceClearHigh, 32'd0, "RegFenceClearHigh reads zero");
    check_first_fields = 1'b0;
  endtask

  // An access in the first cycle after a reset in mid traffic
  task automatic test_reset_midtraffic();
    background_on = 1'b1;
    repeat (50) @(negedge clk);
    background_on = 1'b0;
    ecc_counts = '0;
    apb_write(OffsetTimeoutBase, 32'h1234);
    $display("[%0d] reset_values: reset in mid traffic", cycle);
    order_ras_fenced = '0;
    link_state = LINK_DOWN;
    apply_reset(3);
    apb_expect(OffsetTimeoutBase, 32'h400, "RegTimeoutBase after the second reset");
    apb_write(OffsetLinkControl, 32'h0000_0007);
    apb_expect(OffsetLinkControl, 32'h7, "RegLinkControl written after reset");
  endtask

  // Access types, strobes and unknown offsets
  task automatic test_access();
    logic [11:0] unknown[8] = '{
        12'h02C,
        12'h070,
        12'h100,
        12'h04C,
        12'h060,
        12'hFFC,
        12'h009,
        12'h01E
    };
    $display("[%0d] access: read-write registers with random data and strobes", cycle);
    for (int round = 0; round < 40; round++) begin
      logic [11:0] offset;
      unique case (round % 5)
        0: offset = OffsetLinkControl;
        1: offset = OffsetTimeoutBase;
        2: offset = OffsetIrqEnable;
        3: offset = OffsetParkedThreshold;
        default: offset = OffsetControl;
      endcase
      // Reserved enable bits are covered by the errors test
      apb_write(
          offset,
          32'(random.next64()) & ((offset == OffsetIrqEnable) ? 32'(EventBits) : 32'hFFFF_FFFF),
          4'(random.below(16)));
      apb_check(offset);
    end

    $display("[%0d] access: read-only registers ignore writes", cycle);
    foreach (Offsets[i]) begin
      if (Offsets[i] inside {OffsetId, OffsetBuild, OffsetStatus, OffsetLinkStatus,
                             OffsetFenceLow, OffsetFenceHigh, OffsetFirstAddrLow,
                             OffsetFirstAddrHigh, OffsetParkedCount}) begin
        apb_write(Offsets[i], 32'hFFFF_FFFF);
        apb_check(Offsets[i]);
      end
    end
    apb_expect(OffsetId, ExpectedId, "RegId after a write");

    $display("[%0d] access: offsets without a register", cycle);
    foreach (unknown[i]) begin
      apb_write(unknown[i], 32'hFFFF_FFFF);
      apb_check(unknown[i]);
    end
    // Nothing changed by the refused writes
    foreach (Offsets[i]) apb_check(Offsets[i]);

    $display("[%0d] access: drain request is write-one-to-set", cycle);
    link_state = LINK_UP;
    apb_write(OffsetControl, 32'h2);
    apb_expect(OffsetControl, 32'h2, "drain_request reads one");
    apb_write(OffsetControl, 32'h0);
    apb_expect(OffsetControl, 32'h2, "writing zero keeps drain_request");
    link_state = LINK_DRAIN;
    @(negedge clk);
    apb_expect(OffsetControl, 32'h0, "drain_request clears in LINK_DRAIN");
    link_state = LINK_DOWN;
    apb_write(OffsetControl, 32'h3);
    apb_expect(OffsetControl, 32'h3, "hold_down and drain_request while down");
    apb_write(OffsetControl, 32'h0, 4'h0);
    apb_expect(OffsetControl, 32'h3, "a write without strobes changes nothing");
    apb_write(OffsetControl, 32'h0);
    link_state = LINK_DRAIN;
    @(negedge clk);
    link_state = LINK_DOWN;
    apb_expect(OffsetControl, 32'h0, "hold_down cleared");

    $display("[%0d] access: fence clears and fence readback", cycle);
    for (int round = 0; round < 12; round++) begin
      logic [63:0] fenced;
      fenced = random.next64();
      order_ras_fenced = stream_vec_t'(fenced);
      apb_check(OffsetFenceLow);
      apb_check(OffsetFenceHigh);
      apb_check(OffsetStatus);
      apb_write((round % 2 == 0) ? OffsetFenceClearLow : OffsetFenceClearHigh, 32'(random.next64()),
                4'(random.below(16)));
    end
    order_ras_fenced = '0;
    apb_check(OffsetStatus);
  endtask

  // Error log, overflow, counters and the interrupt
  task automatic test_errors();
    err_event_t        events[NumSources];
    logic       [31:0] data;

    $display("[%0d] errors: one logged event per source", cycle);
    apb_write(OffsetIrqEnable, 32'h0000_3FFE);
    for (int s = 0; s < NumSources; s++) begin
      send_one(s, 2 + s);
      apb_read(OffsetFirstError, data);
      rim_check::check(data[31] && data[3:0] == 4'(2 + s), $sformatf(
                       "errors: source %0d logged as %h", s, data));
      apb_check(OffsetFirstAddrLow);
      apb_check(OffsetFirstAddrHigh);
      apb_expect(OffsetOverflow, 32'd0, "no overflow after one event");
      apb_check(OffsetIrqStatus);
      rim_check::check(rim_irq == 1'b1, "errors: rim_irq raised by an enabled event");
      send_one((s + 1) % NumSources, 13);
      apb_expect(OffsetOverflow, 32'd1, "overflow after a second event");
      apb_check(OffsetFirstError);
      apb_write(OffsetFirstError, 32'h8000_0000);
      apb_read(OffsetFirstError, data);
      rim_check::check(!data[31], "errors: log cleared");
      apb_write(OffsetOverflow, 32'h1);
      apb_write(OffsetIrqStatus, 32'hFFFF);
      apb_expect(OffsetIrqStatus, 32'd0, "status cleared");
      apb_check(OffsetStatus);
    end

    $display("[%0d] errors: counted-only events and ECC counts", cycle);
    send_one(3, CodeCorrected);
    apb_expect(OffsetEccCorrected, 32'd0, "an ERR_ECC_CORRECTED event is not counted");
    apb_expect(OffsetIrqStatus, 32'd0, "an ERR_ECC_CORRECTED event sets no status bit");
    apb_read(OffsetFirstError, data);
    rim_check::check(!data[31], "errors: an ERR_ECC_CORRECTED event is not logged");
    send_one(0, CodeLate);
    send_one(1, CodeLate);
    send_counts(1, 0);
    send_one(3, CodeUncorrected);
    apb_expect(OffsetEccCorrected, 32'd1, "one corrected row read");
    apb_expect(OffsetLateResponses, 32'd2, "two late responses");
    apb_expect(OffsetEccUncorrected, 32'd0, "an ERR_ECC_UNCORRECTED event is not counted");
    apb_expect(OffsetIrqStatus, (32'(1) << CodeLate) | (32'(1) << CodeCorrected),
               "the log event sets no status bit of its own");
    send_counts(0, 1);
    apb_expect(OffsetEccUncorrected, 32'd1, "one uncorrected row read");
    apb_expect(OffsetOverflow, 32'd0, "counted events do not overflow");
    apb_check(OffsetFirstError);
    apb_check(OffsetIrqStatus);

    $display("[%0d] errors: several events in one cycle", cycle);
    apb_write(OffsetFirstError, 32'h8000_0000);
    apb_write(OffsetOverflow, 32'h1);
    foreach (events[s]) events[s] = make_event(3 + s);
    events[SourceParity]   = make_event(CodeLate);
    events[SourceProtocol] = '0;
    send_events(events);
    apb_read(OffsetFirstError, data);
    rim_check::check(data[31] && data[3:0] == 4'd5, $sformatf(
                     "errors: rim_trk should win over rim_lbuf and rim_axi_in, log %h", data));
    apb_expect(OffsetOverflow, 32'd1, "several in one cycle overflow");
    apb_expect(OffsetLateResponses, 32'd3, "late counted once more");

    $display("[%0d] errors: a link parity and a link protocol event in one cycle", cycle);
    apb_write(OffsetIrqStatus, 32'hFFFF);
    apb_write(OffsetFirstError, 32'h8000_0000);
    apb_write(OffsetOverflow, 32'h1);
    foreach (events[s]) events[s] = '0;
    events[SourceParity]   = make_event(int'(ERR_LINK_PARITY));
    events[SourceProtocol] = make_event(int'(ERR_LINK_PROTOCOL));
    send_events(events);
    apb_read(OffsetFirstError, data);
    rim_check::check(data[31] && data[3:0] == 4'(ERR_LINK_PARITY), $sformatf(
                     "errors: the parity event should fill the log, log %h", data));
    apb_expect(OffsetOverflow, 32'd1, "the protocol event sets the overflow");
    apb_expect(OffsetIrqStatus,
               (32'(1) << int'(ERR_LINK_PARITY)) | (32'(1) << int'(ERR_LINK_PROTOCOL)),
               "both link codes set their status bits");
    apb_write(OffsetOverflow, 32'h1);
    send_one(SourceProtocol, int'(ERR_LINK_PROTOCOL));
    apb_expect(OffsetOverflow, 32'd1, "a protocol event alone sets the overflow of a full log");

    $display("[%0d] errors: clears in the cycle of a new event", cycle);
    fork
      apb_write(OffsetFirstError, 32'h8000_0000);
      begin
        @(negedge clk);
        source_event[4] = make_event(1);
        @(negedge clk);
        source_event[4] = '0;
      end
    join
    apb_read(OffsetFirstError, data);
    rim_check::check(data[31] && data[3:0] == 4'd1, $sformatf(
                     "errors: the event in the clearing cycle should be logged, log %h", data));
    fork
      apb_write(OffsetIrqStatus, 32'h0000_0002);
      begin
        @(negedge clk);
        source_event[1] = make_event(1);
        @(negedge clk);
        source_event[1] = '0;
      end
    join
    apb_read(OffsetIrqStatus, data);
    rim_check::check(data[1], "errors: status set again by the event in the clearing cycle");

    $display("[%0d] errors: interrupt enables", cycle);
    apb_write(OffsetIrqStatus, 32'hFFFF);
    apb_write(OffsetIrqEnable, 32'h0000_0100);
    send_one(4, 1);
    repeat (2) @(negedge clk);
    rim_check::check(rim_irq == 1'b0, "errors: a masked event raises no interrupt");
    send_counts(0, 1);
    repeat (2) @(negedge clk);
    rim_check::check(rim_irq == 1'b1, "errors: an enabled uncorrected count raises rim_irq");
    apb_check(OffsetStatus);
    apb_write(OffsetIrqEnable, 32'h0);
    repeat (2) @(negedge clk);
    rim_check::check(rim_irq == 1'b0, "errors: clearing the enable drops rim_irq");

    $display("[%0d] errors: counters cleared by any write", cycle);
    apb_write(OffsetEccCorrected, 32'h0, 4'h1);
    apb_write(OffsetLateResponses, 32'hFFFF_FFFF);
    apb_write(OffsetEccUncorrected, 32'h5);
    apb_expect(OffsetEccCorrected, 32'd0, "corrected count cleared");
    apb_expect(OffsetLateResponses, 32'd0, "late count cleared");
    apb_expect(OffsetEccUncorrected, 32'd0, "uncorrected count cleared");
  endtask

  // Drive the same counts for a number of cycles
  task automatic hold_counts(int corrected, int uncorrected, int dropped, longint cycles);
    @(negedge clk);
    ecc_counts.corrected = ecc_count_t'(corrected);
    ecc_counts.uncorrected = ecc_count_t'(uncorrected);
    ecc_counts.dropped = ecc_count_t'(dropped);
    repeat (cycles) @(negedge clk);
    ecc_counts = '0;
  endtask

  // Clear every ECC record
  task automatic clear_ecc();
    apb_write(OffsetEccCorrected, 32'h0);
    apb_write(OffsetEccUncorrected, 32'h0);
    apb_write(OffsetIrqStatus, 32'hFFFF);
    apb_write(OffsetFirstError, 32'h8000_0000);
    apb_write(OffsetOverflow, 32'h1);
  endtask

  // Line buffer ECC counts of row reads
  task automatic test_ecc_counts();
    logic            [31:0] data;
    longint unsigned        corrected_sum;
    longint unsigned        uncorrected_sum;

    $display("[%0d] ecc_counts: every bank with a corrected error for 100 cycles", cycle);
    clear_ecc();
    hold_counts(NumBanks, 0, 0, 100);
    apb_expect(OffsetEccCorrected, 32'(100 * NumBanks), "RegEccCorrected after 100 cycles");
    apb_expect(OffsetEccUncorrected, 32'd0, "RegEccUncorrected without uncorrectable reads");
    apb_expect(OffsetIrqStatus, 32'(1) << CodeCorrected, "only ERR_ECC_CORRECTED status");
    apb_expect(OffsetOverflow, 32'd0, "corrected reads never overflow");
    apb_read(OffsetFirstError, data);
    rim_check::check(!data[31], "ecc_counts: corrected reads are not logged");

    $display("[%0d] ecc_counts: every bank uncorrectable for 64 cycles, log events dropped", cycle);
    clear_ecc();
    hold_counts(0, NumBanks, 0, 4);
    hold_counts(0, NumBanks, NumBanks - 1, 60);
    apb_expect(OffsetEccUncorrected, 32'(64 * NumBanks), "RegEccUncorrected after 64 cycles");
    apb_expect(OffsetEccCorrected, 32'd0, "RegEccCorrected without corrected reads");
    apb_expect(OffsetIrqStatus, 32'(1) << CodeUncorrected, "only ERR_ECC_UNCORRECTED status");
    apb_expect(OffsetOverflow, (NumBanks > 1) ? 32'd1 : 32'd0,
               "overflow exactly when a log event was dropped");
    apb_read(OffsetFirstError, data);
    rim_check::check(!data[31], "ecc_counts: counts alone fill no log");

    $display("[%0d] ecc_counts: a dropped event alone sets the overflow", cycle);
    clear_ecc();
    send_counts(0, 1, 1);
    apb_expect(OffsetOverflow, 32'd1, "a dropped log event sets RegErrorOverflow");
    apb_expect(OffsetEccUncorrected, 32'd1, "a dropped log event is still counted");

    $display("[%0d] ecc_counts: a read with both kinds", cycle);
    clear_ecc();
    send_counts(1, 1);
    apb_expect(OffsetEccCorrected, 32'd1, "both kinds count once as corrected");
    apb_expect(OffsetEccUncorrected, 32'd1, "both kinds count once as uncorrected");
    apb_expect(OffsetIrqStatus, (32'(1) << CodeCorrected) | (32'(1) << CodeUncorrected),
               "both kinds set both status bits");

    $display("[%0d] ecc_counts: the log event of an uncorrectable read", cycle);
    clear_ecc();
    send_one(3, CodeUncorrected);
    apb_read(OffsetFirstError, data);
    rim_check::check(data[31] && data[3:0] == 4'(CodeUncorrected), $sformatf(
                     "ecc_counts: the log event should fill the log, log %h", data));
    apb_expect(OffsetIrqStatus, 32'd0, "the log event sets no status bit");
    apb_expect(OffsetEccUncorrected, 32'd0, "the log event is not counted");

    $display("[%0d] ecc_counts: clears in the cycle of a count", cycle);
    clear_ecc();
    send_counts(NumBanks, NumBanks);
    fork
      apb_write(OffsetEccCorrected, 32'h0);
      begin
        @(negedge clk);
        ecc_counts.corrected = ecc_count_t'(NumBanks);
        @(negedge clk);
        ecc_counts = '0;
      end
    join
    apb_expect(OffsetEccCorrected, 32'(NumBanks), "the count of the clearing cycle is kept");
    fork
      apb_write(OffsetEccUncorrected, 32'hFFFF_FFFF);
      begin
        @(negedge clk);
        ecc_counts.uncorrected = 1;
        ecc_counts.dropped = 1;
        @(negedge clk);
        ecc_counts = '0;
      end
    join
    apb_expect(OffsetEccUncorrected, 32'd1, "the uncorrected count of the clearing cycle is kept");
    apb_write(OffsetOverflow, 32'h1);
    fork
      apb_write(OffsetOverflow, 32'h1);
      begin
        @(negedge clk);
        ecc_counts.uncorrected = 1;
        ecc_counts.dropped = 1;
        @(negedge clk);
        ecc_counts = '0;
      end
    join
    apb_expect(OffsetOverflow, 32'd1, "a drop in the clearing cycle keeps the overflow");
    fork
      apb_write(OffsetIrqStatus, 32'hFFFF);
      begin
        @(negedge clk);
        ecc_counts.corrected = 1;
        @(negedge clk);
        ecc_counts = '0;
      end
    join
    apb_expect(OffsetIrqStatus, 32'(1) << CodeCorrected,
               "a count in the clearing cycle sets status");

    $display("[%0d] ecc_counts: random counts against the register model", cycle);
    clear_ecc();
    corrected_sum   = 0;
    uncorrected_sum = 0;
    for (int round = 0; round < 2000; round++) begin
      @(negedge clk);
      ecc_counts = random_counts();
      corrected_sum += longint'(ecc_counts.corrected);
      uncorrected_sum += longint'(ecc_counts.uncorrected);
    end
    @(negedge clk);
    ecc_counts = '0;
    apb_expect(OffsetEccCorrected, 32'(corrected_sum), "RegEccCorrected after random counts");
    apb_expect(OffsetEccUncorrected, 32'(uncorrected_sum), "RegEccUncorrected after random counts");
    apb_check(OffsetOverflow);
    apb_check(OffsetIrqStatus);
    $display("[%0d] ecc_counts: %0d corrected and %0d uncorrected row reads in %0d cycles", cycle,
             corrected_sum, uncorrected_sum, ecc_cycles);
  endtask

  // Bits that are not listed read as zero and ignore writes
  task automatic test_enable_bits();
    $display("[%0d] enable_bits: writing every bit of RegIrqEnable", cycle);
    apb_write(OffsetIrqEnable, 32'hFFFF_FFFF);
    apb_expect(OffsetIrqEnable, 32'h0000_3FFE, "only event bits 13 to 1 are enables");
    apb_write(OffsetIrqEnable, 32'h0000_C001);
    apb_expect(OffsetIrqEnable, 32'h0000_0000, "bits 0, 14 and 15 are not enables");
  endtask

  // Codes without a status bit
  task automatic test_undefined_codes();
    int                undefined[         3] = '{0, 14, 15};
    err_event_t        events   [NumSources];
    logic       [31:0] data;

    $display("[%0d] undefined_codes: codes 0, 14 and 15 from every source", cycle);
    apb_write(OffsetIrqEnable, 32'hFFFF_FFFF);
    foreach (undefined[c]) begin
      for (int s = 0; s < NumSources; s++) begin
        send_one(s, undefined[c]);
        apb_read(OffsetIrqStatus, data);
        rim_check::check(
            data == 32'd0, $sformatf(
            "undefined_codes: code %0d from source %0d set status %h", undefined[c], s, data));
        rim_check::check(rim_irq == 1'b0, $sformatf(
                         "undefined_codes: code %0d from source %0d raised rim_irq", undefined[c], s
                         ));
      end
    end

    $display("[%0d] undefined_codes: an undefined and a defined code in one cycle", cycle);
    foreach (events[s]) events[s] = '0;
    events[0] = make_event(15);
    events[1] = make_event(int'(ERR_NDERR));
    events[2] = make_event(14);
    events[3] = make_event(0);
    send_events(events);
    apb_expect(OffsetIrqStatus, 32'(1) << int'(ERR_NDERR), "only the defined code sets its bit");
    apb_write(OffsetIrqStatus, 32'hFFFF);
    apb_expect(OffsetIrqStatus, 32'd0, "status cleared");

    $display("[%0d] undefined_codes: every code at once, many times", cycle);
    for (int round = 0; round < 32; round++) begin
      foreach (events[s]) events[s] = make_event(random.below(16));
      send_events(events);
      apb_check(OffsetIrqStatus);
      apb_check(OffsetFirstError);
      apb_check(OffsetOverflow);
    end
    apb_read(OffsetIrqStatus, data);
    rim_check::check(data[0] == 1'b0 && data[15:14] == 2'b00, $sformatf(
                     "undefined_codes: status %h has an undefined bit", data));
  endtask

  // Parked count and its threshold
  task automatic test_parked();
    logic [31:0] data;
    int          events_before;

    $display("[%0d] parked: the count follows rim_trk and a zero threshold", cycle);
    apb_write(OffsetIrqEnable, 32'(1) << CodeParked);
    parked_count = 1;
    @(negedge clk);
    apb_expect(OffsetParkedCount, 32'd1, "RegParkedCount with one tracker parked");
    apb_expect(OffsetIrqStatus, 32'(1) << CodeParked, "ERR_PARKED above a zero threshold");
    apb_expect(OffsetFirstError, 32'h8000_0000 | CodeParked, "ERR_PARKED in the first-error log");
    apb_expect(OffsetFirstAddrLow, 32'd0, "ERR_PARKED logs no address");
    rim_check::check(rim_irq == 1'b1, "parked: an enabled ERR_PARKED raises rim_irq");

    $display("[%0d] parked: no second event while the count stays above", cycle);
    apb_write(OffsetIrqStatus, 32'hFFFF);
    apb_write(OffsetFirstError, 32'h8000_0000);
    events_before = parked_events;
    for (int count = 2; count <= NumTrackers; count = count * 2) begin
      parked_count = trk_count_t'(count);
      repeat (3) @(negedge clk);
    end
    apb_expect(OffsetParkedCount, 32'(NumTrackers), "RegParkedCount with every tracker parked");
    apb_expect(OffsetIrqStatus, 32'd0, "no ERR_PARKED while the count stays above");
    rim_check::check(parked_events == events_before, "parked: the model logged a second event");

    $display("[%0d] parked: the count passes a raised threshold", cycle);
    parked_count = 0;
    apb_write(OffsetParkedThreshold, 32'd5);
    apb_expect(OffsetParkedThreshold, 32'd5, "RegParkedThreshold written");
    for (int count = 1; count <= 5; count++) begin
      parked_count = trk_count_t'(count);
      @(negedge clk);
    end
    apb_expect(OffsetIrqStatus, 32'd0, "no ERR_PARKED at the threshold");
    parked_count = 6;
    @(negedge clk);
    apb_expect(OffsetIrqStatus, 32'(1) << CodeParked, "ERR_PARKED one above the threshold");
    apb_write(OffsetIrqStatus, 32'hFFFF);

    $display("[%0d] parked: back to the threshold and above again", cycle);
    parked_count = 5;
    @(negedge clk);
    parked_count = 7;
    @(negedge clk);
    apb_expect(OffsetIrqStatus, 32'(1) << CodeParked, "ERR_PARKED after the count fell back");
    apb_expect(OffsetOverflow, 32'd1, "the second ERR_PARKED overflows the log");
    apb_write(OffsetIrqStatus, 32'hFFFF);
    apb_write(OffsetOverflow, 32'h1);

    $display("[%0d] parked: a threshold written below the count", cycle);
    apb_write(OffsetParkedThreshold, 32'd7);
    apb_expect(OffsetIrqStatus, 32'd0, "no ERR_PARKED with the count at the threshold");
    apb_write(OffsetParkedThreshold, 32'h0006, 4'h1);
    apb_read(OffsetIrqStatus, data);
    rim_check::check(data == (32'(1) << CodeParked), $sformatf(
                     "parked: lowering the threshold below the count gave status %h", data));

    $display("[%0d] parked: ERR_PARKED beside a rim_trk event in one cycle", cycle);
    apb_write(OffsetIrqStatus, 32'hFFFF);
    apb_write(OffsetFirstError, 32'h8000_0000);
    apb_write(OffsetOverflow, 32'h1);
    parked_count = 0;
    @(negedge clk);
    fork
      begin
        parked_count = 8;
        @(negedge clk);
      end
      begin
        source_event[SourceTracker] = make_event(int'(ERR_NDERR));
        @(negedge clk);
        source_event[SourceTracker] = '0;
      end
    join
    apb_read(OffsetFirstError, data);
    rim_check::check(data[31] && data[3:0] == 4'(ERR_NDERR), $sformatf(
                     "parked: the rim_trk event should fill the log, log %h", data));
    apb_expect(OffsetOverflow, 32'd1, "ERR_PARKED beside it sets the overflow");
    apb_check(OffsetIrqStatus);
    rim_check::check(parked_events > 0, "parked: no ERR_PARKED event was modelled");
  endtask

  // Stand in for rim_order, where a set wins over a clear of the same cycle
  always @(negedge clk) begin
    if (follow_fences) begin
      order_ras_fenced = (order_ras_fenced & ~ras_order_fence_clear) | ras_order_fence_set;
    end
  end

  // Send one rim_trk event of a given code and stream
  task automatic send_tracker(int code, int stream);
    err_event_t events[NumSources];
    foreach (events[s]) events[s] = '0;
    events[SourceTracker] = make_event(code);
    events[SourceTracker].stream = stream_t'(stream);
    send_events(events);
  endtask

  // Read both fence registers and compare them with the expected fences
  task automatic expect_fences(logic [63:0] fenced, string what);
    apb_expect(OffsetFenceLow, fenced[31:0], $sformatf("%s, RegFenceLow", what));
    apb_expect(OffsetFenceHigh, (NumStreams > 32) ? fenced[63:32] : 32'd0, $sformatf(
               "%s, RegFenceHigh", what));
  endtask

  // Fences set by lost lines and cleared by software
  task automatic test_fences();
    logic [63:0] fenced;
    int          sets_before;

    follow_fences = 1'b1;
    order_ras_fenced = '0;
    fenced = '0;

    $display("[%0d] fences: a lost line of rim_trk fences each stream", cycle);
    for (int stream = 0; stream < NumStreams; stream++) begin
      send_tracker(int'(ERR_LOST_LINE), stream);
      repeat (FenceBound) @(negedge clk);
      fenced[stream] = 1'b1;
      expect_fences(fenced, $sformatf("fences: lost line of stream %0d", stream));
    end
    rim_check::check(fence_sets_seen >= NumStreams, $sformatf(
                     "fences: %0d fence sets for %0d lost lines", fence_sets_seen, NumStreams));
    apb_expect(OffsetStatus, {27'd0, 1'b1, 1'b0, 3'(link_state)}, "fences: RegStatus fenced bit");

    $display("[%0d] fences: software clears every fence", cycle);
    apb_write(OffsetFenceClearLow, 32'hFFFF_FFFF);
    apb_write(OffsetFenceClearHigh, 32'hFFFF_FFFF);
    fenced = '0;
    expect_fences(fenced, "fences: after the clears");

    $display("[%0d] fences: events that do not fence", cycle);
    sets_before = fence_sets_seen;
    for (int code = 1; code < 16; code++) begin
      for (int source = 0; source < NumSources; source++) begin
        err_event_t events[NumSources];
        if (code == int'(ERR_LOST_LINE)) continue;
        if ((source == SourceTracker) && (code == int'(ERR_WRITE_TIMEOUT))) continue;
        foreach (events[s]) events[s] = '0;
        events[source] = make_event(code);
        send_events(events);
      end
    end
    repeat (FenceBound) @(negedge clk);
    rim_check::check(
        fence_sets_seen == sets_before, $sformatf(
        "fences: %0d fence sets from events that do not fence", fence_sets_seen - sets_before));
    expect_fences(fenced, "fences: after events that do not fence");
    apb_write(OffsetIrqStatus, 32'hFFFF);
    apb_write(OffsetFirstError, 32'h8000_0000);
    apb_write(OffsetOverflow, 32'h1);

    $display("[%0d] fences: lost lines of two streams in consecutive cycles", cycle);
    send_tracker(int'(ERR_LOST_LINE), 1);
    send_tracker(int'(ERR_LOST_LINE), NumStreams - 1);
    repeat (FenceBound) @(negedge clk);
    fenced[1] = 1'b1;
    fenced[NumStreams-1] = 1'b1;
    expect_fences(fenced, "fences: two lost lines");

    $display("[%0d] fences: a lost line in the cycle of a clear of its stream", cycle);
    fork
      apb_write(OffsetFenceClearLow, 32'h0000_0002);
      begin
        // Send the event in the access phase of the clear
        @(negedge clk);
        source_event[SourceTracker] = make_event(int'(ERR_LOST_LINE));
        source_event[SourceTracker].stream = stream_t'(1);
        events_sent++;
        @(negedge clk);
        source_event[SourceTracker] = '0;
      end
    join
    repeat (FenceBound) @(negedge clk);
    expect_fences(fenced, "fences: a lost line beside a clear keeps the fence");
    apb_write(OffsetFenceClearLow, 32'hFFFF_FFFF);
    apb_write(OffsetFenceClearHigh, 32'hFFFF_FFFF);
    fenced = '0;
    expect_fences(fenced, "fences: cleared again");

    $display("[%0d] fences: %0d lost lines, %0d fence sets, longest wait %0d cycles", cycle,
             lost_lines_sent, fence_sets_seen, fence_latency_max);
    rim_check::check(lost_lines_sent > 0, "fences: no lost line was sent");
    follow_fences = 1'b0;
  endtask

  // Random accesses against random events, fences and link states
  task automatic test_random(int count);
    $display("[%0d] random: %0d accesses", cycle, count);
    background_on = 1'b1;
    for (int number = 0; number < count; number++) begin
      logic [11:0] offset;
      int          choice;
      choice = random.below(100);
      if (choice < 4) begin
        offset = 12'(random.below(64) * 4 + random.below(2));
      end else begin
        offset = Offsets[random.below(NumOffsets)];
      end
      if (random.chance(35)) begin
        logic [31:0] data;
        data = (random.chance(50)) ? 32'hFFFF_FFFF : 32'(random.next64());
        // Reserved enable bits are covered by the errors test
        if (offset == OffsetIrqEnable) data = data & 32'(EventBits);
        apb_write(offset, data, random.chance(70) ? 4'hF : 4'(random.below(16)));
      end else begin
        apb_check(offset);
      end
      if (random.chance(10)) repeat (random.below(5)) @(negedge clk);
      if (number % 1000 == 999) begin
        $display("[%0d] random: %0d accesses, %0d events, %0d IRQ rises", cycle, number + 1,
                 events_sent, irq_rises);
      end
    end
    background_on = 1'b0;
    foreach (source_event[s]) source_event[s] = '0;
    ecc_counts = '0;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "test_ras_registers";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("%s: seed %0d, %0d trackers, %0d streams", test_name, seed, NumTrackers, NumStreams);
    random = new(64'(seed));
    cycle = 0;
    background_on = 1'b0;
    follow_fences = 1'b0;
    fence_sets_seen = 0;
    lost_lines_sent = 0;
    fence_latency_max = 0;
    check_first_fields = 1'b0;
    order_ras_fenced = '0;
    parked_count = '0;
    parked_events = 0;
    ecc_cycles = 0;
    link_state = LINK_DOWN;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    apply_reset(4);
    unique case (test_name)
      "test_ras_reset_values": test_reset_values();
      "test_ras_registers": begin
        test_reset_midtraffic();
        test_access();
      end
      "test_ras_enable_bits": test_enable_bits();
      "test_ras_errors": test_errors();
      "test_ras_undefined_codes": test_undefined_codes();
      "test_ras_parked": test_parked();
      "test_ras_ecc_counts": test_ecc_counts();
      "test_ras_random": test_random(4000);
      "test_ras_fences": test_fences();
      default: rim_check::check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    repeat (4) @(negedge clk);
    $display("[%0d] %s: %0d reads checked, %0d writes, %0d events, %0d PSLVERR, %0d clears", cycle,
             test_name, reads_checked, writes_done, events_sent, slverr_seen, clears_seen);
    $display("[%0d] %s: %0d lost lines, %0d fence sets, longest fence wait %0d cycles", cycle,
             test_name, lost_lines_sent, fence_sets_seen, fence_latency_max);
    rim_check::check(reads_checked > 0, "no register was read");
    rim_check::finish(test_name);
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
