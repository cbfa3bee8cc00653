// Read order top-level tests

// A read that passes a held read of the same line
// The AW of the held stream waits for its W beats, so the AR of that stream
// behind it is held aside, and so is the later AR of the same ARID to the
// line under test. A third AR, of another ARID, to that line is split at once.
// It is chained ahead of the held read and returns its R beats before the
// held read sends its ReadOnce, and both reads return the line as it was.
class test_read_passes_held_read extends rim_tb_test;
  localparam int unsigned HeldStream = 3;
  localparam int unsigned LineStream = 7;
  localparam int unsigned WriteId = 2;
  localparam int unsigned HeldId = 4;
  localparam int unsigned PassingId = 1;
  localparam int unsigned WriteLag = 300;

  rim_tb_axi_txn burst;
  rim_tb_axi_txn blocking;
  rim_tb_axi_txn held;
  rim_tb_axi_txn passing;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.pct_rready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    burst = page_write(HeldStream, WriteId, 0, 0);
    burst.w_delay = WriteLag;
    env.axi.push_write(burst);
    next_phase("4 KB burst with lagging W beats");
  endfunction

  virtual function void advance();
    line_addr_t line_addr;
    if (phase == 1 && burst.accepted) begin
      line_addr = line_on_home(LineStream, 0, 0, 0);

      // Queue the three ARs in this order
      blocking = line_read(HeldStream, HeldId, line_on_home(HeldStream, 1, 0, 0));
      held = line_read(LineStream, HeldId, line_addr);
      passing = line_read(LineStream, PassingId, line_addr);
      env.axi.push_read(blocking);
      env.axi.push_read(held);
      env.axi.push_read(passing);
      next_phase($sformatf("held and passing reads of %s queued", rim_tb_line_name(line_addr)));
      return;
    end
    if (phase == 2) begin
      super.advance();
    end
  endfunction

  virtual function void check_end();
    expect_true(held.answered && passing.answered, "a read of the line was not answered");
    expect_true(passing.pieces[0].request_cycle < held.pieces[0].request_cycle, $sformatf(
                "the passing read requested the line at %0d, not before the held read at %0d",
                passing.pieces[0].request_cycle,
                held.pieces[0].request_cycle
                ));
    expect_true(passing.answer_cycle < held.pieces[0].request_cycle, $sformatf(
                "the passing read was answered at %0d, not before the held read's ReadOnce at %0d",
                passing.answer_cycle,
                held.pieces[0].request_cycle
                ));
    rim_tb_log::info($sformatf(
                     "passing read answered at %0d, held read requested at %0d and answered at %0d",
                     passing.answer_cycle,
                     held.pieces[0].request_cycle,
                     held.answer_cycle
                     ));
  endfunction
endclass

// Selection of the read order tests by name
class rim_tb_reads_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_read_passes_held_read": begin
        test_read_passes_held_read t = new(env);
        return t;
      end
      default: return rim_tb_held_read_factory::create(env);
    endcase
  endfunction
endclass
