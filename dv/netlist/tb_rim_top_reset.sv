// Bridge reset from X

`timescale 1ns / 1ps

module tb_rim_top_reset;

  import rim_pkg::*;

  localparam int ResetCycles = 8;
  localparam int SyncCycles = 3;
  localparam int CheckCycles = 32;

  logic                            clk;
  logic                            rst_n;

  // AXI inputs at their idle values
  logic                            s_axi_awvalid;
  axi_id_t                         s_axi_awid;
  addr_t                           s_axi_awaddr;
  axi_len_t                        s_axi_awlen;
  axi_size_t                       s_axi_awsize;
  logic         [             1:0] s_axi_awburst;
  axi_atop_t                       s_axi_awatop;
  axi_user_t                       s_axi_awuser;
  logic                            s_axi_wvalid;
  beat_data_t                      s_axi_wdata;
  beat_strb_t                      s_axi_wstrb;
  logic                            s_axi_wlast;
  beat_poison_t                    s_axi_wuser;
  logic                            s_axi_bready;
  logic                            s_axi_arvalid;
  axi_id_t                         s_axi_arid;
  addr_t                           s_axi_araddr;
  axi_len_t                        s_axi_arlen;
  axi_size_t                       s_axi_arsize;
  logic         [             1:0] s_axi_arburst;
  axi_user_t                       s_axi_aruser;
  logic                            s_axi_rready;

  // Coherent port and APB inputs at their idle values
  logic                            mesh_rim_req_credit;
  logic                            mesh_rim_rsp_credit;
  logic                            mesh_rim_dat_credit;
  logic                            mesh_rim_rsp_valid;
  rsp_flit_t                       mesh_rim_rsp_flit;
  logic                            mesh_rim_snp_valid;
  snp_flit_t                       mesh_rim_snp_flit;
  logic                            mesh_rim_dat_valid;
  dat_flit_t                       mesh_rim_dat_flit;
  logic                            mesh_rim_link_ack;
  logic                            apb_psel;
  logic                            apb_penable;
  logic                            apb_pwrite;
  logic         [ApbAddrWidth-1:0] apb_paddr;
  logic         [ApbDataWidth-1:0] apb_pwdata;
  logic         [             3:0] apb_pstrb;
  logic         [             2:0] apb_pprot;

  // Outputs
  wire                             s_axi_awready;
  wire                             s_axi_wready;
  wire                             s_axi_bvalid;
  axi_id_t                         s_axi_bid;
  wire          [             1:0] s_axi_bresp;
  wire                             s_axi_arready;
  wire                             s_axi_rvalid;
  axi_id_t                         s_axi_rid;
  beat_data_t                      s_axi_rdata;
  wire          [             1:0] s_axi_rresp;
  wire                             s_axi_rlast;
  beat_poison_t                    s_axi_ruser;
  wire                             rim_mesh_req_valid;
  req_flit_t                       rim_mesh_req_flit;
  wire                             rim_mesh_rsp_valid;
  rsp_flit_t                       rim_mesh_rsp_flit;
  wire                             rim_mesh_dat_valid;
  dat_flit_t                       rim_mesh_dat_flit;
  wire                             rim_mesh_rsp_credit;
  wire                             rim_mesh_snp_credit;
  wire                             rim_mesh_dat_credit;
  wire                             rim_mesh_link_req;
  wire                             apb_pready;
  wire          [ApbDataWidth-1:0] apb_prdata;
  wire                             apb_pslverr;
  wire                             rim_irq;

  rim_top u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axi_awvalid      (s_axi_awvalid),
      .s_axi_awready      (s_axi_awready),
      .s_axi_awid         (s_axi_awid),
      .s_axi_awaddr       (s_axi_awaddr),
      .s_axi_awlen        (s_axi_awlen),
      .s_axi_awsize       (s_axi_awsize),
      .s_axi_awburst      (s_axi_awburst),
      .s_axi_awatop       (s_axi_awatop),
      .s_axi_awuser       (s_axi_awuser),
      .s_axi_wvalid       (s_axi_wvalid),
      .s_axi_wready       (s_axi_wready),
      .s_axi_wdata        (s_axi_wdata),
      .s_axi_wstrb        (s_axi_wstrb),
      .s_axi_wlast        (s_axi_wlast),
      .s_axi_wuser        (s_axi_wuser),
      .s_axi_bvalid       (s_axi_bvalid),
      .s_axi_bready       (s_axi_bready),
      .s_axi_bid          (s_axi_bid),
      .s_axi_bresp        (s_axi_bresp),
      .s_axi_arvalid      (s_axi_arvalid),
      .s_axi_arready      (s_axi_arready),
      .s_axi_arid         (s_axi_arid),
      .s_axi_araddr       (s_axi_araddr),
      .s_axi_arlen        (s_axi_arlen),
      .s_axi_arsize       (s_axi_arsize),
      .s_axi_arburst      (s_axi_arburst),
      .s_axi_aruser       (s_axi_aruser),
      .s_axi_rvalid       (s_axi_rvalid),
      .s_axi_rready       (s_axi_rready),
      .s_axi_rid          (s_axi_rid),
      .s_axi_rdata        (s_axi_rdata),
      .s_axi_rresp        (s_axi_rresp),
      .s_axi_rlast        (s_axi_rlast),
      .s_axi_ruser        (s_axi_ruser),
      .rim_mesh_req_valid (rim_mesh_req_valid),
      .rim_mesh_req_flit  (rim_mesh_req_flit),
      .mesh_rim_req_credit(mesh_rim_req_credit),
      .rim_mesh_rsp_valid (rim_mesh_rsp_valid),
      .rim_mesh_rsp_flit  (rim_mesh_rsp_flit),
      .mesh_rim_rsp_credit(mesh_rim_rsp_credit),
      .rim_mesh_dat_valid (rim_mesh_dat_valid),
      .rim_mesh_dat_flit  (rim_mesh_dat_flit),
      .mesh_rim_dat_credit(mesh_rim_dat_credit),
      .mesh_rim_rsp_valid (mesh_rim_rsp_valid),
      .mesh_rim_rsp_flit  (mesh_rim_rsp_flit),
      .rim_mesh_rsp_credit(rim_mesh_rsp_credit),
      .mesh_rim_snp_valid (mesh_rim_snp_valid),
      .mesh_rim_snp_flit  (mesh_rim_snp_flit),
      .rim_mesh_snp_credit(rim_mesh_snp_credit),
      .mesh_rim_dat_valid (mesh_rim_dat_valid),
      .mesh_rim_dat_flit  (mesh_rim_dat_flit),
      .rim_mesh_dat_credit(rim_mesh_dat_credit),
      .rim_mesh_link_req  (rim_mesh_link_req),
      .mesh_rim_link_ack  (mesh_rim_link_ack),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_pready         (apb_pready),
      .apb_prdata         (apb_prdata),
      .apb_pslverr        (apb_pslverr),
      .rim_irq            (rim_irq)
  );

  always #1.39 clk = ~clk;

  // Control outputs, which the reset chapter holds low in reset
  // The flit and beat payloads are registered without a reset and qualified
  // by their valid, so they stay unknown until the first transfer.
  wire [14:0] control = {
    s_axi_awready,
    s_axi_wready,
    s_axi_arready,
    s_axi_bvalid,
    s_axi_rvalid,
    apb_pready,
    apb_pslverr,
    rim_mesh_req_valid,
    rim_mesh_rsp_valid,
    rim_mesh_dat_valid,
    rim_mesh_rsp_credit,
    rim_mesh_snp_credit,
    rim_mesh_dat_credit,
    rim_mesh_link_req,
    rim_irq
  };

  int errors = 0;

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    s_axi_awvalid = 1'b0;
    s_axi_awid = '0;
    s_axi_awaddr = '0;
    s_axi_awlen = '0;
    s_axi_awsize = '0;
    s_axi_awburst = '0;
    s_axi_awatop = '0;
    s_axi_awuser = '0;
    s_axi_wvalid = 1'b0;
    s_axi_wdata = '0;
    s_axi_wstrb = '0;
    s_axi_wlast = 1'b0;
    s_axi_wuser = '0;
    s_axi_bready = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_arid = '0;
    s_axi_araddr = '0;
    s_axi_arlen = '0;
    s_axi_arsize = '0;
    s_axi_arburst = '0;
    s_axi_aruser = '0;
    s_axi_rready = 1'b0;
    mesh_rim_req_credit = 1'b0;
    mesh_rim_rsp_credit = 1'b0;
    mesh_rim_dat_credit = 1'b0;
    mesh_rim_rsp_valid = 1'b0;
    mesh_rim_rsp_flit = '0;
    mesh_rim_snp_valid = 1'b0;
    mesh_rim_snp_flit = '0;
    mesh_rim_dat_valid = 1'b0;
    mesh_rim_dat_flit = '0;
    mesh_rim_link_ack = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;

    // Check that the flops start unknown, or the test proves nothing
    #0.1;
    $display("reset: outputs before reset %b", control);
    if (!$isunknown(control)) begin
      $display("ERROR reset: every output is known before the reset");
      errors++;
    end

    // Assert the reset before the first clock edge
    rst_n = 1'b0;

    // Check the reset values on every cycle of the reset
    repeat (ResetCycles) begin
      @(negedge clk);
      if (control !== '0) begin
        $display("ERROR reset: output not low in reset at %0t: %b", $realtime, control);
        errors++;
      end
    end

    // Release the reset away from the clock edge
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    $display("reset: released at %0t", $realtime);

    // Check the reset values until the synchronizer lets go
    repeat (SyncCycles) begin
      @(negedge clk);
      if (control !== '0) begin
        $display("ERROR reset: output not low in the synchronizer cycles at %0t: %b", $realtime,
                 control);
        errors++;
      end
    end

    // Check every control output on every cycle after the release
    repeat (CheckCycles) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        $display("ERROR reset: unknown output at %0t: %b", $realtime, control);
        errors++;
      end
    end
    $display("reset: outputs after %0d cycles %b", CheckCycles, control);

    if (errors == 0) begin
      $display("test_reset_from_x: PASS");
    end else begin
      $display("test_reset_from_x: FAIL, %0d cycles with wrong or unknown outputs", errors);
    end
    $finish;
  end

endmodule
