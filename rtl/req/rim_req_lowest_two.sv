// Two lowest requests

module rim_req_lowest_two #(
    parameter  int unsigned Width      = 16,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] request_in,
    output logic                  first_valid_out,
    output logic [IndexWidth-1:0] first_index_out,
    output logic                  second_valid_out,
    output logic [IndexWidth-1:0] second_index_out
);

  logic [Width-1:0] one_or_more;
  logic [Width-1:0] two_or_more;
  logic [Width-1:0] first;
  logic [Width-1:0] second;

  // Encode a one-hot vector
  function automatic logic [IndexWidth-1:0] encode(logic [Width-1:0] onehot);
    logic [IndexWidth-1:0] index;
    index = '0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
      index = index | ({IndexWidth{onehot[bit_index]}} & IndexWidth'(bit_index));
    end
    return index;
  endfunction

  // Count requests at or below each position
  // A doubling scan carries, for every position, whether one and whether two
  // requests lie at or below it, so both picks come out of one log-depth pass.
  always_comb begin
    one_or_more = request_in;
    two_or_more = '0;
    for (int unsigned shift = 1; shift < Width; shift = shift * 2) begin
      two_or_more = two_or_more | (two_or_more << shift) | (one_or_more & (one_or_more << shift));
      one_or_more = one_or_more | (one_or_more << shift);
    end
  end

  // Keep the first and second request
  assign first = request_in & ~(one_or_more << 1);
  assign second = request_in & (one_or_more << 1) & ~(two_or_more << 1);

  assign first_valid_out = (request_in != '0);
  assign first_index_out = encode(first);
  assign second_valid_out = (second != '0);
  assign second_index_out = encode(second);

endmodule
