// Random source, verdict and line helpers

typedef longint unsigned cycle_t;

// Seeded random source
// A local xorshift generator keeps payloads and timing identical for one
// seed whatever the simulator's own seeding does.
class rim_tb_rng;
  local bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == '0) begin
      state = 64'h1;
    end
    void'(next64());
  endfunction

  function bit [63:0] next64();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned bound);
    bit [63:0] value;
    if (bound == 0) begin
      return 0;
    end
    value = next64();
    return int'(value[63:32] % bound);
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function rim_pkg::line_data_t line();
    rim_pkg::line_data_t value;
    for (int i = 0; i < rim_pkg::WordsPerLine; i++) begin
      value[64*i+:64] = next64();
    end
    return value;
  endfunction
endclass

// Verdict and progress messages
class rim_tb_log;
  static cycle_t now = 0;
  static int unsigned errors = 0;
  static int unsigned checks = 0;
  static int unsigned max_printed_per_area = 8;
  static bit verbose = 1'b0;
  static string first_error = "";
  static int unsigned area_errors[string];

  static function void error(string area, string message);
    errors++;
    if (!area_errors.exists(area)) begin
      area_errors[area] = 0;
    end
    area_errors[area]++;
    if (first_error == "") begin
      first_error = $sformatf("%s: %s", area, message);
    end
    // Show the first few errors of every area, and always why a test stopped
    if (area_errors[area] <= max_printed_per_area || area == "watchdog" || area == "end") begin
      $display("[%0d] ERROR %s: %s", now, area, message);
    end else if (area_errors[area] == max_printed_per_area + 1) begin
      $display("[%0d] further %s errors are counted but not shown", now, area);
    end
  endfunction

  static function void check(bit condition, string area, string message);
    checks++;
    if (!condition) begin
      error(area, message);
    end
  endfunction

  static function void info(string message);
    $display("[%0d] %s", now, message);
  endfunction

  static function void note(string message);
    if (verbose) begin
      $display("[%0d] %s", now, message);
    end
  endfunction
endclass

// Expand a byte mask to a bit mask
function automatic rim_pkg::line_data_t rim_tb_mask_bits(rim_pkg::line_mask_t mask);
  rim_pkg::line_data_t bits;
  for (int b = 0; b < rim_pkg::LineBytes; b++) begin
    bits[8*b+:8] = {8{mask[b]}};
  end
  return bits;
endfunction

// Put new bytes over a base line under a byte mask
function automatic rim_pkg::line_data_t rim_tb_merge(
    rim_pkg::line_data_t base, rim_pkg::line_data_t data, rim_pkg::line_mask_t mask);
  rim_pkg::line_data_t bits;
  bits = rim_tb_mask_bits(mask);
  return (data & bits) | (base & ~bits);
endfunction

// Byte lanes of a set of 64-bit words
function automatic rim_pkg::line_mask_t rim_tb_word_lanes(rim_pkg::line_poison_t words);
  rim_pkg::line_mask_t lanes;
  for (int w = 0; w < rim_pkg::WordsPerLine; w++) begin
    lanes[8*w+:8] = {8{words[w]}};
  end
  return lanes;
endfunction

// Recompute line poison from a fill and the piece's W poison
function automatic rim_pkg::line_poison_t rim_tb_merge_poison(
    rim_pkg::line_poison_t fill, rim_pkg::line_poison_t wpoison, rim_pkg::line_mask_t mask);
  rim_pkg::line_poison_t result;
  for (int w = 0; w < rim_pkg::WordsPerLine; w++) begin
    if (mask[8*w+:8] == 8'hFF) begin
      result[w] = wpoison[w];
    end else if (mask[8*w+:8] == 8'h00) begin
      result[w] = fill[w];
    end else begin
      result[w] = wpoison[w] | fill[w];
    end
  end
  return result;
endfunction

// Compare two lines on the given byte lanes
function automatic bit rim_tb_lanes_equal(rim_pkg::line_data_t a, rim_pkg::line_data_t b,
                                          rim_pkg::line_mask_t lanes);
  rim_pkg::line_data_t bits;
  bits = rim_tb_mask_bits(lanes);
  return (a & bits) == (b & bits);
endfunction

// Initial memory contents of a line
function automatic rim_pkg::line_data_t rim_tb_initial_line(rim_pkg::line_addr_t line_addr);
  rim_pkg::line_data_t value;
  bit [63:0] x;
  for (int w = 0; w < rim_pkg::WordsPerLine; w++) begin
    x = {line_addr, 3'(w)} * 64'h9E37_79B9_7F4A_7C15 + 64'h632B_E59B_D9B4_E019;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    value[64*w+:64] = x ^ (x >> 31);
  end
  return value;
endfunction

// Even parity per 64 payload bits
function automatic logic [rim_pkg::ReqParityWidth-1:0] rim_tb_req_parity(
    rim_pkg::req_payload_t payload);
  logic [  rim_pkg::ReqFlitWidth-1:0] bits;
  logic [rim_pkg::ReqParityWidth-1:0] parity;
  bits = payload;
  for (int i = 0; i < rim_pkg::ReqParityWidth; i++) begin
    parity[i] = ^bits[64*i+:64];
  end
  return parity;
endfunction

function automatic logic [rim_pkg::RspParityWidth-1:0] rim_tb_rsp_parity(
    rim_pkg::rsp_payload_t payload);
  logic [  rim_pkg::RspFlitWidth-1:0] bits;
  logic [rim_pkg::RspParityWidth-1:0] parity;
  bits = payload;
  for (int i = 0; i < rim_pkg::RspParityWidth; i++) begin
    parity[i] = ^bits[64*i+:64];
  end
  return parity;
endfunction

function automatic logic [rim_pkg::SnpParityWidth-1:0] rim_tb_snp_parity(
    rim_pkg::snp_payload_t payload);
  logic [  rim_pkg::SnpFlitWidth-1:0] bits;
  logic [rim_pkg::SnpParityWidth-1:0] parity;
  bits = payload;
  for (int i = 0; i < rim_pkg::SnpParityWidth; i++) begin
    parity[i] = ^bits[64*i+:64];
  end
  return parity;
endfunction

function automatic logic [rim_pkg::DatParityWidth-1:0] rim_tb_dat_parity(
    rim_pkg::dat_payload_t payload);
  logic [  rim_pkg::DatFlitWidth-1:0] bits;
  logic [rim_pkg::DatParityWidth-1:0] parity;
  bits = payload;
  for (int i = 0; i < rim_pkg::DatParityWidth; i++) begin
    parity[i] = ^bits[64*i+:64];
  end
  return parity;
endfunction

// Line address in hexadecimal with its byte address
function automatic string rim_tb_line_name(rim_pkg::line_addr_t line_addr);
  return $sformatf("line 0x%0h (home %0d)", {line_addr, 6'b0}, rim_pkg::home_of(line_addr));
endfunction

// CPU lanes of shared lines
// On a shared line the CPU agents store into the top eight bytes, two bytes
// each, and DMA writes leave those bytes alone, so every byte has one writer.
localparam int unsigned CpuLaneBase = 56;
localparam int unsigned NumCpus = 4;

function automatic bit rim_tb_is_cpu_line(rim_pkg::line_addr_t line_addr);
  return line_addr[1:0] == 2'b11;
endfunction

function automatic rim_pkg::line_mask_t rim_tb_cpu_lanes(int unsigned cpu);
  rim_pkg::line_mask_t mask;
  mask = '0;
  mask[CpuLaneBase+2*cpu] = 1'b1;
  mask[CpuLaneBase+2*cpu+1] = 1'b1;
  return mask;
endfunction
