// Coherent link package

package rim_link_pkg;
  import rim_pkg::*;

  // Flit layout
  localparam int unsigned SlotsPerFlit = 2;
  localparam int unsigned ParityGroupWidth = 64;
  localparam int unsigned BeatWidth = (BeatsPerLine > 1) ? $clog2(BeatsPerLine) : 1;
  localparam int unsigned BeatBytes = DataWidth / 8;

  typedef logic [BeatWidth-1:0] beat_t;

  // Transmit credits
  localparam int unsigned CreditWidth = 5;

  typedef logic [CreditWidth-1:0] credit_t;

  // Receive credit returns
  localparam int unsigned SnpReturnWidth = 2;
  localparam int unsigned DatReturnWidth = $clog2((NumBanks + 2) * BeatsPerLine + 1);

  typedef logic [SnpReturnWidth-1:0] snp_return_t;
  typedef logic [DatReturnWidth-1:0] dat_return_t;

  // Drain timeout steps
  localparam int unsigned DrainPrescaleWidth = 8;

  typedef logic [DrainPrescaleWidth-1:0] drain_prescale_t;

  // Received message checks
  // The response error field has four codes and the package names three, so
  // the top code is the reserved one that every receiver refuses.
  localparam resp_err_e RespErrReserved = resp_err_e'({$bits(resp_err_e) {1'b1}});
  localparam txn_id_t TxnIdHighMask = ~txn_id_t'((1 << TagWidth) - 1);

  // Even parity per group
  function automatic logic [ReqParityWidth-1:0] req_parity(req_payload_t payload);
    logic [ReqFlitWidth-1:0] bits;
    bits = payload;
    for (int i = 0; i < ReqParityWidth; i++) begin
      req_parity[i] = ^bits[ParityGroupWidth*i+:ParityGroupWidth];
    end
  endfunction

  function automatic logic [RspParityWidth-1:0] rsp_parity(rsp_payload_t payload);
    logic [RspFlitWidth-1:0] bits;
    bits = payload;
    for (int i = 0; i < RspParityWidth; i++) begin
      rsp_parity[i] = ^bits[ParityGroupWidth*i+:ParityGroupWidth];
    end
  endfunction

  function automatic logic [SnpParityWidth-1:0] snp_parity(snp_payload_t payload);
    logic [SnpFlitWidth-1:0] bits;
    bits = payload;
    for (int i = 0; i < SnpParityWidth; i++) begin
      snp_parity[i] = ^bits[ParityGroupWidth*i+:ParityGroupWidth];
    end
  endfunction

  function automatic logic [DatParityWidth-1:0] dat_parity(dat_payload_t payload);
    logic [DatFlitWidth-1:0] bits;
    bits = payload;
    for (int i = 0; i < DatParityWidth; i++) begin
      dat_parity[i] = ^bits[ParityGroupWidth*i+:ParityGroupWidth];
    end
  endfunction

endpackage
