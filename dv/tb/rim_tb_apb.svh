// APB requester agent

class rim_tb_apb_op;
  bit write;
  logic [rim_pkg::ApbAddrWidth-1:0] addr;
  logic [rim_pkg::ApbDataWidth-1:0] wdata;
  logic [3:0] strb;
  bit check;
  logic [rim_pkg::ApbDataWidth-1:0] expect_data;
  logic [rim_pkg::ApbDataWidth-1:0] expect_mask;

  // Bits under the choice mask must equal one of the choices
  logic [rim_pkg::ApbDataWidth-1:0] choice_mask;
  logic [rim_pkg::ApbDataWidth-1:0] choices[$];
  bit expect_error;
  bit done;
  logic [rim_pkg::ApbDataWidth-1:0] rdata;
  bit slverr;
  string what;
endclass

class rim_tb_apb;
  virtual rim_tb_apb_if vif;
  rim_tb_apb_op q[$];
  rim_tb_apb_op cur;
  bit access;
  int unsigned wait_cycles;

  // Timeout registers as written, for the answer watchdog
  int unsigned timeout_base = 'h400;
  int unsigned drain_timeout = 'h40;

  function new(virtual rim_tb_apb_if vif);
    this.vif = vif;
  endfunction

  function rim_tb_apb_op write(logic [rim_pkg::ApbAddrWidth-1:0] addr,
                               logic [rim_pkg::ApbDataWidth-1:0] data, string what);
    rim_tb_apb_op op;
    op = new();
    op.write = 1'b1;
    op.addr = addr;
    op.wdata = data;
    op.strb = 4'hF;
    op.what = what;
    q.push_back(op);
    return op;
  endfunction

  function rim_tb_apb_op read(logic [rim_pkg::ApbAddrWidth-1:0] addr, string what);
    rim_tb_apb_op op;
    op = new();
    op.write = 1'b0;
    op.addr = addr;
    op.strb = 4'h0;
    op.what = what;
    q.push_back(op);
    return op;
  endfunction

  function rim_tb_apb_op read_check(logic [rim_pkg::ApbAddrWidth-1:0] addr,
                                    logic [rim_pkg::ApbDataWidth-1:0] expect_data,
                                    logic [rim_pkg::ApbDataWidth-1:0] expect_mask, string what);
    rim_tb_apb_op op;
    op = read(addr, what);
    op.check = 1'b1;
    op.expect_data = expect_data;
    op.expect_mask = expect_mask;
    return op;
  endfunction

  function bit idle();
    return cur == null && q.size() == 0;
  endfunction

  function void reset();
    q.delete();
    cur = null;
    access = 1'b0;
    timeout_base = 'h400;
    drain_timeout = 'h40;
  endfunction

  function void drive_idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  function void check_reset_outputs();
    rim_tb_log::check(vif.pready !== 1'b1 && vif.pslverr !== 1'b1, "reset",
                      "APB pready or pslverr high in reset");
    rim_tb_log::check(vif.irq !== 1'b1, "reset", "rim_irq high in reset");
  endfunction

  function void sample ();
    bit chosen;
    if (cur == null || !access) begin
      return;
    end
    if (vif.pready === 1'b1) begin
      cur.done   = 1'b1;
      cur.rdata  = vif.prdata;
      cur.slverr = vif.pslverr === 1'b1;
      rim_tb_log::check(cur.slverr == cur.expect_error, "apb", $sformatf(
                        "%s at 0x%03h: pslverr %0b", cur.what, cur.addr, cur.slverr));
      if (cur.check) begin
        rim_tb_log::check((cur.rdata & cur.expect_mask) === (cur.expect_data & cur.expect_mask),
                          "apb", $sformatf(
                          "%s at 0x%03h reads 0x%08h, expected 0x%08h mask 0x%08h",
                          cur.what,
                          cur.addr,
                          cur.rdata,
                          cur.expect_data,
                          cur.expect_mask
                          ));
      end
      if (cur.choices.size() != 0) begin
        chosen = 1'b0;
        foreach (cur.choices[i]) begin
          chosen |= (cur.rdata & cur.choice_mask) === (cur.choices[i] & cur.choice_mask);
        end
        rim_tb_log::check(chosen, "apb", $sformatf(
                          "%s at 0x%03h reads 0x%08h, expected one of %p under mask 0x%08h",
                          cur.what,
                          cur.addr,
                          cur.rdata,
                          cur.choices,
                          cur.choice_mask
                          ));
      end
      if (cur.write && !cur.slverr && cur.strb[1:0] == 2'b11) begin
        if (cur.addr == rim_pkg::RegTimeoutBase) timeout_base = int'(cur.wdata[15:0]);
        if (cur.addr == rim_pkg::RegLinkControl) drain_timeout = int'(cur.wdata[15:0]);
      end
      rim_tb_log::note($sformatf(
                       "APB %s 0x%03h = 0x%08h",
                       cur.write ? "write" : "read",
                       cur.addr,
                       cur.write ? cur.wdata : cur.rdata
                       ));
      cur = null;
      access = 1'b0;
    end else begin
      wait_cycles++;
    end
  endfunction

  function void drive();
    if (cur != null && !access) begin
      access = 1'b1;
    end else if (cur == null && q.size() != 0) begin
      cur = q.pop_front();
      access = 1'b0;
    end
    vif.psel = cur != null;
    vif.penable = cur != null && access;
    if (cur != null) begin
      vif.pwrite = cur.write;
      vif.paddr  = cur.addr;
      vif.pwdata = cur.write ? cur.wdata : '0;
      vif.pstrb  = cur.strb;
    end
  endfunction
endclass
