// Link message check cover points

// The cover module reads only the headers of the received flits.
/* verilator lint_off UNUSEDSIGNAL */
module rim_link_cover
  import rim_pkg::*;
  import rim_link_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        rsp_valid_s1,
    input rsp_flit_t   rsp_flit_s1,
    input logic        rsp_parity_ok,
    input logic        snp_valid_s1,
    input logic        snp_parity_ok,
    input logic        dat_valid_s1,
    input logic        dat_parity_ok,
    input dat_header_t dat_header_s1,
    input logic        dat_header_ok_s1,
    input logic        trk_link_protocol_error
);

  logic rsp_bad_opcode;
  logic rsp_reserved_err;
  logic rsp_dbid_err;
  logic rsp_grant_err;
  logic rsp_txn_high;
  logic dat_checked;
  logic dat_bad_opcode;
  logic dat_reserved_err;
  logic dat_txn_high;
  logic dat_beat_wrong;

  // Classify each slot of a response flit with good parity
  always_comb begin
    rsp_bad_opcode   = 1'b0;
    rsp_reserved_err = 1'b0;
    rsp_dbid_err     = 1'b0;
    rsp_grant_err    = 1'b0;
    rsp_txn_high     = 1'b0;
    for (int slot = 0; slot < SlotsPerFlit; slot++) begin
      rsp_msg_t message;
      logic     checked;
      message = rsp_flit_s1.payload.slot[slot];
      checked = rsp_valid_s1 && rsp_parity_ok && message.valid;
      if (checked) begin
        unique case (message.opcode)
          RSP_COMP, RSP_RETRY_ACK: begin
            rsp_reserved_err |= (message.err == RespErrReserved);
            rsp_txn_high |= |(message.txn_id & TxnIdHighMask);
          end
          RSP_COMP_DBID: begin
            rsp_dbid_err |= (message.err != RESP_OK);
            rsp_txn_high |= |(message.txn_id & TxnIdHighMask);
          end
          RSP_CREDIT_GRANT: rsp_grant_err |= (message.err != RESP_OK);
          default: rsp_bad_opcode = 1'b1;
        endcase
      end
    end
  end

  // Classify a data flit with good parity
  // The beat check is the only one left when the other header checks pass.
  assign dat_checked = dat_valid_s1 && dat_parity_ok;
  assign dat_bad_opcode = dat_checked && (dat_header_s1.opcode != DAT_COMP_DATA);
  assign dat_reserved_err = dat_checked && (dat_header_s1.err == RespErrReserved);
  assign dat_txn_high = dat_checked && (|(dat_header_s1.txn_id & TxnIdHighMask));
  assign dat_beat_wrong = dat_checked && !dat_header_ok_s1 && !dat_bad_opcode &&
      !dat_reserved_err && !dat_txn_high;

  // Parity on every incoming channel
  check_rsp_parity :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid_s1 && !rsp_parity_ok);
  check_snp_parity :
  cover property (@(posedge clk) disable iff (!rst_n) snp_valid_s1 && !snp_parity_ok);
  check_dat_parity :
  cover property (@(posedge clk) disable iff (!rst_n) dat_valid_s1 && !dat_parity_ok);

  // Incoming-message checks
  check_rsp_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_bad_opcode);
  check_dat_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) dat_bad_opcode);
  check_rsp_reserved_err :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_reserved_err);
  check_dat_reserved_err :
  cover property (@(posedge clk) disable iff (!rst_n) dat_reserved_err);
  check_dbid_err :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_dbid_err);
  check_grant_err :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_grant_err);
  check_rsp_txn_high :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_txn_high);
  check_dat_txn_high :
  cover property (@(posedge clk) disable iff (!rst_n) dat_txn_high);
  check_dat_beat :
  cover property (@(posedge clk) disable iff (!rst_n) dat_beat_wrong);
  check_unexpected_response :
  cover property (@(posedge clk) disable iff (!rst_n) trk_link_protocol_error);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind rim_link_rx rim_link_cover u_rim_link_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rsp_valid_s1           (rsp_valid_s1),
    .rsp_flit_s1            (rsp_flit_s1),
    .rsp_parity_ok          (rsp_parity_ok),
    .snp_valid_s1           (snp_valid_s1),
    .snp_parity_ok          (snp_parity_ok),
    .dat_valid_s1           (dat_valid_s1),
    .dat_parity_ok          (dat_parity_ok),
    .dat_header_s1          (dat_header_s1),
    .dat_header_ok_s1       (dat_header_ok_s1),
    .trk_link_protocol_error(trk_link_protocol_error)
);
