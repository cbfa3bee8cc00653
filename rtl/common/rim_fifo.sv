// Flop FIFO

module rim_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear_in,
    input  logic                  push_valid_in,
    output logic                  push_ready_out,
    input  T                      push_data_in,
    output logic                  pop_valid_out,
    input  logic                  pop_ready_in,
    output T                      pop_data_out,
    output logic [CountWidth-1:0] count_out
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PointerWidth-1:0] LastPointer = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  T                        storage_q       [Depth];
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [  CountWidth-1:0] count_q;
  logic                    push_fire;
  logic                    pop_fire;

  // Handshakes
  // push_ready_out depends on the flopped count only, so no combinational path
  // runs from pop_ready_in to push_ready_out. A full FIFO takes no push even in
  // a cycle that pops, and Depth 1 therefore moves one entry every two cycles.
  assign push_ready_out = (count_q != FullCount);
  assign pop_valid_out = (count_q != '0);
  assign push_fire = push_valid_in & push_ready_out;
  assign pop_fire = pop_valid_out & pop_ready_in;

  // Storage
  always_ff @(posedge clk) begin
    if (push_fire) begin
      storage_q[write_pointer_q] <= push_data_in;
    end
  end

  assign pop_data_out = storage_q[read_pointer_q];

  // Write pointer
  // A clear empties the FIFO for the next cycle. A push in the same cycle is
  // lost, while a pop in that cycle still takes the head entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (clear_in) begin
      write_pointer_q <= '0;
    end else if (push_fire) begin
      write_pointer_q <= (write_pointer_q == LastPointer) ? '0 : write_pointer_q + 1'b1;
    end
  end

  // Read pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (clear_in) begin
      read_pointer_q <= '0;
    end else if (pop_fire) begin
      read_pointer_q <= (read_pointer_q == LastPointer) ? '0 : read_pointer_q + 1'b1;
    end
  end

  // Occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear_in) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count_out = count_q;

endmodule
