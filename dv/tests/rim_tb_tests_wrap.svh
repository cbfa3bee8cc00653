// Wrapping write top-level tests

// A WRAP burst that starts inside a slow line
// Sixteen half-line beats cover an aligned block of eight lines, starting in
// the upper half of the block's second line. That line is visited again by
// the last beats, so its piece is listed after the other seven. Its grant
// comes late, while the home snoops the next line just after its CompAck. The
// snooped line is committed by then and must be supplied with SnpRespData,
// and every other line must be visible before the start line.
class test_wrap_start_line_last extends rim_tb_test;
  localparam int unsigned Stream = 2;
  localparam int unsigned Id = 3;
  localparam int unsigned BlockLines = 8;
  localparam int unsigned HalfLineSize = 5;
  localparam int unsigned StartLatency = 400;
  localparam int unsigned SnoopDelay = 5;

  rim_tb_axi_txn burst;
  line_addr_t start_line;
  line_addr_t snooped_line;
  cycle_t seen_at[line_addr_t];

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    addr_t base;
    rim_tb_hline ln;
    base = env.axi.page_addr(Stream, 0);
    start_line = base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(1);
    snooped_line = start_line + line_addr_t'(1);

    // Hold back the start line and snoop the next one
    ln = env.home.get_line(start_line);
    ln.latency_override = StartLatency;
    ln = env.home.get_line(snooped_line);
    ln.snoop_on_ack = 1;
    ln.snoop_on_ack_delay = SnoopDelay;

    burst = env.axi.make_write(Stream, Id, {start_line, 6'd32}, 2 * BlockLines - 1, HalfLineSize,
                               AXI_BURST_WRAP, 0);
    env.axi.push_write(burst);
    next_phase("wrapping burst from the middle of a slow line, the next line snooped");
  endfunction

  virtual function void advance();
    // Note when each line becomes visible at its home
    foreach (burst.pieces[k]) begin
      line_addr_t line_addr;
      line_addr = burst.pieces[k].line_addr;
      if (burst.pieces[k].data_seen && !seen_at.exists(line_addr)) begin
        seen_at[line_addr] = env.now;
        rim_tb_log::info($sformatf("wrap: %s visible", rim_tb_line_name(line_addr)));
      end
    end
    super.advance();
  endfunction

  virtual function void check_end();
    rim_tb_hline snooped;
    expect_true(burst.answered && burst.resp_seen == AXI_RESP_OKAY,
                "the wrapping burst was not answered with OKAY");
    expect_true(burst.pieces.size() == BlockLines, $sformatf(
                "set-up: the burst covers %0d lines, not %0d", burst.pieces.size(), BlockLines));
    if (!seen_at.exists(start_line)) begin
      rim_tb_log::error("test", "the start line never became visible");
      return;
    end

    // Expect the start line last
    foreach (burst.pieces[k]) begin
      line_addr_t line_addr;
      line_addr = burst.pieces[k].line_addr;
      if (line_addr == start_line) begin
        continue;
      end
      expect_true(seen_at.exists(line_addr) && seen_at[line_addr] < seen_at[start_line], $sformatf(
                  "%s was not visible before the start line", rim_tb_line_name(line_addr)));
    end

    snooped = env.home.lines[snooped_line];
    expect_true(snooped.supplies == 1 && snooped.releases == 0, $sformatf(
                "snooped line: %0d supplies and %0d releases (expected 1 and 0)",
                snooped.supplies,
                snooped.releases
                ));
  endfunction
endclass

// Selection of the wrapping write tests by name
class rim_tb_wrap_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_wrap_start_line_last": begin
        test_wrap_start_line_last t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
