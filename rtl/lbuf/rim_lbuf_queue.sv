// Line buffer shift queue

module rim_lbuf_queue #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push_valid_in,
    input  T                      push_data_in,
    input  logic                  pop_in,
    input  logic [     Depth-1:0] kill_in,
    input  logic                  clear_in,
    output T                      entry_out    [Depth],
    output logic [     Depth-1:0] occupied_out,
    output logic [     Depth-1:0] live_out,
    output logic [CountWidth-1:0] count_out
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [     Depth-1:0] live_q;
  logic [CountWidth-1:0] count_q;
  logic                  pop_fire;
  logic                  push_fire;
  logic [CountWidth-1:0] kept_count;
  logic [     Depth-1:0] live_kept;

  // Handshakes
  // Entry 0 is the head. A push finds room when the queue is not full or when
  // the head leaves in the same cycle.
  assign pop_fire   = pop_in && (count_q != '0) && !clear_in;
  assign push_fire  = push_valid_in && ((count_q != FullCount) || pop_fire) && !clear_in;
  assign kept_count = count_q - CountWidth'(pop_fire);
  assign live_kept  = live_q & ~kill_in;

  // Shift and append entries
  // Keep each entry in a register of its own slot. One array of entries would
  // be inferred as a memory, which synthesis refuses above 4,096 bits.
  for (genvar slot = 0; slot < Depth; slot++) begin : gen_slot
    T     entry_q;
    logic shift_in;
    logic append;

    if (slot + 1 < Depth) begin : gen_shift
      assign shift_in = pop_fire && (CountWidth'(slot + 1) < count_q);
    end else begin : gen_last
      assign shift_in = 1'b0;
    end

    assign append = push_fire && (kept_count == CountWidth'(slot));

    always_ff @(posedge clk) begin
      if (append) begin
        entry_q <= push_data_in;
      end else if (shift_in) begin
        entry_q <= entry_out[(slot+1)%Depth];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[slot] <= 1'b0;
      end else if (clear_in) begin
        live_q[slot] <= 1'b0;
      end else if (append) begin
        live_q[slot] <= 1'b1;
      end else if (shift_in) begin
        live_q[slot] <= live_kept[(slot+1)%Depth];
      end else if (pop_fire || kill_in[slot]) begin
        live_q[slot] <= live_kept[slot] && !pop_fire;
      end
    end

    assign entry_out[slot] = entry_q;
    assign occupied_out[slot] = (CountWidth'(slot) < count_q);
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

  assign live_out  = live_q & occupied_out;
  assign count_out = count_q;

endmodule
