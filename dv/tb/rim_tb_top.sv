// Top-level testbench

module rim_tb_top;
  import rim_pkg::*;
  import rim_tb_pkg::*;
  import rim_tb_test_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned HalfPeriod = 5;

  logic clk;
  logic rst_n;

  rim_tb_axi_if axi_if (.clk(clk));
  rim_tb_mesh_if mesh_if (.clk(clk));
  rim_tb_apb_if apb_if (.clk(clk));

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Design under test
  rim_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awvalid(axi_if.awvalid),
      .s_axi_awready(axi_if.awready),
      .s_axi_awid(axi_if.awid),
      .s_axi_awaddr(axi_if.awaddr),
      .s_axi_awlen(axi_if.awlen),
      .s_axi_awsize(axi_if.awsize),
      .s_axi_awburst(axi_if.awburst),
      .s_axi_awatop(axi_if.awatop),
      .s_axi_awuser(axi_if.awuser),
      .s_axi_wvalid(axi_if.wvalid),
      .s_axi_wready(axi_if.wready),
      .s_axi_wdata(axi_if.wdata),
      .s_axi_wstrb(axi_if.wstrb),
      .s_axi_wlast(axi_if.wlast),
      .s_axi_wuser(axi_if.wuser),
      .s_axi_bvalid(axi_if.bvalid),
      .s_axi_bready(axi_if.bready),
      .s_axi_bid(axi_if.bid),
      .s_axi_bresp(axi_if.bresp),
      .s_axi_arvalid(axi_if.arvalid),
      .s_axi_arready(axi_if.arready),
      .s_axi_arid(axi_if.arid),
      .s_axi_araddr(axi_if.araddr),
      .s_axi_arlen(axi_if.arlen),
      .s_axi_arsize(axi_if.arsize),
      .s_axi_arburst(axi_if.arburst),
      .s_axi_aruser(axi_if.aruser),
      .s_axi_rvalid(axi_if.rvalid),
      .s_axi_rready(axi_if.rready),
      .s_axi_rid(axi_if.rid),
      .s_axi_rdata(axi_if.rdata),
      .s_axi_rresp(axi_if.rresp),
      .s_axi_rlast(axi_if.rlast),
      .s_axi_ruser(axi_if.ruser),
      .rim_mesh_req_valid(mesh_if.req_valid),
      .rim_mesh_req_flit(mesh_if.req_flit),
      .mesh_rim_req_credit(mesh_if.req_credit),
      .rim_mesh_rsp_valid(mesh_if.rsp_out_valid),
      .rim_mesh_rsp_flit(mesh_if.rsp_out_flit),
      .mesh_rim_rsp_credit(mesh_if.rsp_out_credit),
      .rim_mesh_dat_valid(mesh_if.dat_out_valid),
      .rim_mesh_dat_flit(mesh_if.dat_out_flit),
      .mesh_rim_dat_credit(mesh_if.dat_out_credit),
      .mesh_rim_rsp_valid(mesh_if.rsp_in_valid),
      .mesh_rim_rsp_flit(mesh_if.rsp_in_flit),
      .rim_mesh_rsp_credit(mesh_if.rsp_in_credit),
      .mesh_rim_snp_valid(mesh_if.snp_valid),
      .mesh_rim_snp_flit(mesh_if.snp_flit),
      .rim_mesh_snp_credit(mesh_if.snp_credit),
      .mesh_rim_dat_valid(mesh_if.dat_in_valid),
      .mesh_rim_dat_flit(mesh_if.dat_in_flit),
      .rim_mesh_dat_credit(mesh_if.dat_in_credit),
      .rim_mesh_link_req(mesh_if.link_req),
      .mesh_rim_link_ack(mesh_if.link_ack),
      .apb_psel(apb_if.psel),
      .apb_penable(apb_if.penable),
      .apb_pwrite(apb_if.pwrite),
      .apb_paddr(apb_if.paddr),
      .apb_pwdata(apb_if.pwdata),
      .apb_pstrb(apb_if.pstrb),
      .apb_pprot(apb_if.pprot),
      .apb_pready(apb_if.pready),
      .apb_prdata(apb_if.prdata),
      .apb_pslverr(apb_if.pslverr),
      .rim_irq(apb_if.irq)
  );

  // Line buffer bit flips
  // rim_top builds the line buffer from the RAM wrapper's array in
  // simulation, so the flips go straight into that array. A netlist build
  // (RIM_NETLIST) has register-file macros there instead, so it leaves the
  // flips and the row watch out and stops any test that queues a flip.
`ifndef RIM_NETLIST
  int unsigned flip_count;
  int unsigned flip_bank;
  int unsigned flip_address;
  lbuf_row_bits_t flip_bits;
  bit flip_conditional;
  lbuf_row_bits_t flip_match_mask;
  lbuf_row_bits_t flip_match_bits;

  if (LbufRowBits != rim_lbuf_pkg::RowCodeWidth) begin : gen_flip_width_error
    $fatal(1, "the testbench row layout does not match the line buffer row width");
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_flip
    always @(flip_count) begin
      if (flip_bank == bank) begin
        if (flip_conditional && ((dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[
            flip_address] & flip_match_mask) != flip_match_bits)) begin
          rim_tb_lbuf_inject::restored--;
        end else begin
          dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[flip_address] =
              dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[flip_address] ^ flip_bits;
        end
        rim_tb_lbuf_inject::last_row =
            dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[flip_address];
      end
    end
  end

  // Line buffer row watch
  // A test watches one tracker row to see when a write to it has landed.
  lbuf_row_bits_t watch_row;

  if (NumBanks == 1) begin : gen_watch_one_bank
    always @(negedge clk) begin
      watch_row = dut.u_lbuf.gen_bank[0].u_bank.u_ram.gen_array.memory_q[
          rim_tb_lbuf_inject::watch_address];
    end
  end else begin : gen_watch_two_banks
    always @(negedge clk) begin
      if (rim_tb_lbuf_inject::watch_bank == 0) begin
        watch_row = dut.u_lbuf.gen_bank[0].u_bank.u_ram.gen_array.memory_q[
            rim_tb_lbuf_inject::watch_address];
      end else begin
        watch_row = dut.u_lbuf.gen_bank[1].u_bank.u_ram.gen_array.memory_q[
            rim_tb_lbuf_inject::watch_address];
      end
    end
  end

  // Line buffer read corruption
  // Each bank looks at its RAM's read and write ports before the edge. It
  // undoes the previous flip, except on bits that the last edge wrote, keeps
  // the number of reads of each row since its last write, and flips the row
  // that the next edge reads while the window is open. A read at the edge
  // of a write sees the old row, so it sees the flip.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_corrupt
    localparam int unsigned RowsPerBank = NumTrackers / NumBanks;

    int unsigned    row_reads     [RowsPerBank];
    bit             undo_pending;
    int unsigned    undo_address;
    lbuf_row_bits_t undo_bits;
    bit             read_seen;
    int unsigned    read_address;
    bit             write_seen;
    int unsigned    write_address;
    lbuf_row_bits_t write_mask;

    always @(negedge clk) begin
      lbuf_row_bits_t flip;
      int unsigned word;

      // Undo the last flip
      if (undo_pending) begin
        flip = undo_bits;
        if (write_seen && write_address == undo_address) begin
          flip = flip & ~write_mask;
        end
        dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[undo_address] =
            dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[undo_address] ^ flip;
        undo_pending = 1'b0;
      end

      // Count reads since the last write
      if (read_seen) begin
        row_reads[read_address]++;
      end
      if (write_seen) begin
        row_reads[write_address] = 0;
      end

      // Sample the ports for the next edge
      read_seen = dut.u_lbuf.gen_bank[bank].u_bank.u_ram.rd_enable_in === 1'b1;
      read_address = int'(dut.u_lbuf.gen_bank[bank].u_bank.u_ram.rd_address_in);
      write_seen = dut.u_lbuf.gen_bank[bank].u_bank.u_ram.wr_enable_in === 1'b1;
      write_address = int'(dut.u_lbuf.gen_bank[bank].u_bank.u_ram.wr_address_in);
      write_mask = dut.u_lbuf.gen_bank[bank].u_bank.u_ram.wr_mask_in;
      rim_tb_lbuf_inject::bank_reading[bank] = read_seen;
      rim_tb_lbuf_inject::bank_read_address[bank] = read_address;

      // Flip the row the next edge reads
      if (bank == 0 && rim_tb_lbuf_inject::corrupt_open) begin
        rim_tb_lbuf_inject::corrupt_cycles++;
      end
      if (rim_tb_lbuf_inject::corrupt_open && read_seen) begin
        flip = rim_tb_lbuf_inject::corrupt_flip(row_reads[read_address], word);
        dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[read_address] =
            dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[read_address] ^ flip;
        undo_pending = 1'b1;
        undo_address = read_address;
        undo_bits = flip;
        rim_tb_lbuf_inject::corrupt_seen(bank, read_address, word);
      end
    end
  end

  // Line buffer pair read corruption
  // Each bank looks at the read ports of both banks before the edge. At the
  // first read of the armed row, each of the two banks flips the row it
  // reads if both read, and the armed bank records a miss otherwise. The
  // flips are undone after the edge as for the read corruption above.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_pair
    localparam int unsigned OtherBank = NumBanks - 1 - bank;

    bit             undo_pending;
    int unsigned    undo_address;
    lbuf_row_bits_t undo_bits;
    bit             write_seen;
    int unsigned    write_address;
    lbuf_row_bits_t write_mask;

    always @(negedge clk) begin
      lbuf_row_bits_t flip;
      bit own_read;
      int unsigned own_address;
      bit other_read;
      int unsigned other_address;
      bit armed_here;
      bit armed_read;
      int unsigned word;

      // Undo the last flip
      if (undo_pending) begin
        flip = undo_bits;
        if (write_seen && write_address == undo_address) begin
          flip = flip & ~write_mask;
        end
        dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[undo_address] =
            dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[undo_address] ^ flip;
        undo_pending = 1'b0;
      end

      // Sample both banks for the next edge
      own_read = dut.u_lbuf.gen_bank[bank].u_bank.u_ram.rd_enable_in === 1'b1;
      own_address = int'(dut.u_lbuf.gen_bank[bank].u_bank.u_ram.rd_address_in);
      other_read = dut.u_lbuf.gen_bank[OtherBank].u_bank.u_ram.rd_enable_in === 1'b1;
      other_address = int'(dut.u_lbuf.gen_bank[OtherBank].u_bank.u_ram.rd_address_in);
      write_seen = dut.u_lbuf.gen_bank[bank].u_bank.u_ram.wr_enable_in === 1'b1;
      write_address = int'(dut.u_lbuf.gen_bank[bank].u_bank.u_ram.wr_address_in);
      write_mask = dut.u_lbuf.gen_bank[bank].u_bank.u_ram.wr_mask_in;

      // Flip this bank's row of a pair read
      armed_here = rim_tb_lbuf_inject::pair_bank == bank;
      if (armed_here) begin
        armed_read = own_read && own_address == rim_tb_lbuf_inject::pair_address;
      end else begin
        armed_read = other_read && other_address == rim_tb_lbuf_inject::pair_address;
      end
      if (rim_tb_lbuf_inject::pair_armed && armed_read) begin
        if (OtherBank != bank && own_read && other_read) begin
          flip = rim_tb_lbuf_inject::pair_flip(armed_here, word);
          dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[own_address] =
              dut.u_lbuf.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[own_address] ^ flip;
          undo_pending = 1'b1;
          undo_address = own_address;
          undo_bits = flip;
          rim_tb_lbuf_inject::pair_seen(bank, own_address, word, armed_here);
        end else if (armed_here) begin
          rim_tb_lbuf_inject::pair_alone(bank, own_address);
        end
        rim_tb_lbuf_inject::pair_fired = 1'b1;
      end
    end
  end

  // Disarm the pair read at the edge that made it
  always @(posedge clk) begin
    if (rim_tb_lbuf_inject::pair_fired) begin
      rim_tb_lbuf_inject::pair_armed = 1'b0;
      rim_tb_lbuf_inject::pair_fired = 1'b0;
    end
  end

  // Bank read results
  // A test that needs errors found in one cycle by both banks reads these to
  // show that its stimulus reached that cycle.
  bit [NumBanks-1:0] bank_read_corrected;
  bit [NumBanks-1:0] bank_read_uncorrectable;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank_ecc
    always @(negedge clk) begin
      bank_read_corrected[bank] = dut.u_lbuf.bank_ecc[bank].corrected;
      bank_read_uncorrectable[bank] = dut.u_lbuf.bank_ecc[bank].uncorrectable;
    end
  end

  // Apply one queued flip
  function automatic void apply_line_buffer_flip();
    rim_tb_lbuf_flip flip;
    if (rim_tb_lbuf_inject::pending.size() == 0) begin
      return;
    end
    flip = rim_tb_lbuf_inject::pending.pop_front();
    flip_bank = flip.bank;
    flip_address = flip.address;
    flip_bits = flip.bits;
    flip_conditional = flip.conditional;
    flip_match_mask = flip.match_mask;
    flip_match_bits = flip.match_bits;
    flip_count++;
    if (flip.conditional) begin
      rim_tb_lbuf_inject::restored++;
    end else begin
      rim_tb_lbuf_inject::applied++;
    end
  endfunction

`else
  function automatic void apply_line_buffer_flip();
    if (rim_tb_lbuf_inject::pending.size() != 0 || rim_tb_lbuf_inject::corrupt_open) begin
      $fatal(1, "line buffer flips need the RTL line buffer, which a netlist build does not have");
    end
  endfunction
`endif

`ifndef RIM_NETLIST
  // Give the synchronized and staged resets a falling edge at time zero
  // Simulation clears a flop with an asynchronous reset only on the falling
  // edge of its reset. When the synchronizer or a unit's reset stage starts
  // at a random 0, the first assertion of rst_n is no edge on its output, and
  // every flop behind it keeps its random value until the first clock edge,
  // where the bound checkers already sample it. Hardware holds those flops
  // cleared from the start.
  initial begin
    force dut.rst_sync_n = 1'b1;
    force dut.rst_axi_in_n = 1'b1;
    force dut.rst_trk_n = 1'b1;
    force dut.rst_snp_n = 1'b1;
    force dut.rst_lbuf_n = 1'b1;
    force dut.rst_order_n = 1'b1;
    force dut.rst_req_n = 1'b1;
    force dut.rst_rd_n = 1'b1;
    force dut.rst_atom_n = 1'b1;
    force dut.rst_link_n = 1'b1;
    force dut.rst_ras_n = 1'b1;
    #0.5;
    release dut.rst_sync_n;
    release dut.rst_axi_in_n;
    release dut.rst_trk_n;
    release dut.rst_snp_n;
    release dut.rst_lbuf_n;
    release dut.rst_order_n;
    release dut.rst_req_n;
    release dut.rst_rd_n;
    release dut.rst_atom_n;
    release dut.rst_link_n;
    release dut.rst_ras_n;
  end
`endif

  // Test sequence
  // Inputs are driven one time step after the rising edge and every output
  // is sampled two steps before the next one, so the models see each
  // handshake exactly as the design's flops do.
  initial begin
    rim_tb_env   env;
    rim_tb_test  test;
    int unsigned verdict;

    // Assert the reset one step after time zero so that it has an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    env  = new(axi_if, mesh_if, apb_if);
    test = rim_tb_test_factory::create(env);
    if (test == null) begin
      $display("RESULT FAIL unknown test");
      $finish;
    end

    env.drive_idle();
    test.configure();
    env.start();
    test.built();

    forever begin
      @(posedge clk);
      #1;
      if (env.reset_release_pending()) begin
        rst_n = 1'b1;
      end
      env.drive();
      #(2 * HalfPeriod - 4);
      if (env.reset_assert_pending()) begin
        rst_n = 1'b0;
      end
      #1;
      env.sample(rst_n);
`ifndef RIM_NETLIST
      rim_tb_lbuf_inject::watched_row = watch_row;
      rim_tb_lbuf_inject::read_corrected = bank_read_corrected;
      rim_tb_lbuf_inject::read_uncorrectable = bank_read_uncorrectable;
`endif
      test.step();
      apply_line_buffer_flip();
      if (env.finished()) begin
        break;
      end
    end

    verdict = env.report();
    $display("RESULT %s %s", (verdict == 0) ? "PASS" : "FAIL", env.cfg.test_name);
    $finish;
  end

endmodule
