// AXI transactions and their line pieces

typedef class rim_tb_axi_txn;

// One line piece of a burst
class rim_tb_piece;
  static int unsigned next_uid = 0;

  int unsigned uid;
  rim_tb_axi_txn txn;
  rim_pkg::piece_kind_e kind;
  rim_pkg::order_class_e order_class;
  int unsigned stream;
  rim_pkg::axi_id_t id;
  longint unsigned seq;
  rim_pkg::line_addr_t line_addr;
  int unsigned visit;
  rim_pkg::line_mask_t mask;
  rim_pkg::line_data_t data;
  rim_pkg::line_poison_t wpoison;
  int version;

  // Versions of its line that a read may return, and the one it returned
  int floor_version;
  int read_version;

  // State seen at the homes
  bit bound;
  int unsigned tag;
  bit requested;
  bit granted;
  bit visible;
  bit must_commit;
  bit data_seen;
  bit failed;
  bit done;
  int unsigned losses;
  int unsigned requests;
  bit escalated;
  bit final_comp;

  // An injected error may end the piece's wait for a CreditGrant unseen
  bit retry_may_end;

  // An R beat of this read's line came back with SLVERR
  bit error_beat;

  // The link reset failed the piece while it was unfinished on the mesh
  bit reset_failed;

  // Response the reference predicts for the piece
  bit must_fail;
  bit may_fail;

  // Words a line buffer error left poisoned, and those whose data is lost
  rim_pkg::line_poison_t ecc_poison;
  rim_pkg::line_poison_t ecc_unknown;

  // A line buffer error made the byte mask unknown, so WritePtl data goes out
  // with a full mask
  bit ecc_mask_lost;

  // Read data given by the home, and whether an R beat of this piece took it
  bit read_data_valid;
  bit read_claimed;
  rim_pkg::line_data_t read_data;
  rim_pkg::line_poison_t read_poison;
  cycle_t request_cycle;
  cycle_t data_cycle;
  cycle_t data_flit_cycle;

  function new();
    uid = next_uid++;
    visit = 1;
    ecc_poison = '0;
    ecc_unknown = '0;
    ecc_mask_lost = 1'b0;
    retry_may_end = 1'b0;
  endfunction

  function bit is_write();
    return kind != rim_pkg::KIND_READ;
  endfunction

  function string name();
    return $sformatf(
        "piece %0d (%s, stream %0d, id %0d, seq %0d, %s, %s%s)",
        uid,
        kind.name(),
        stream,
        id,
        seq,
        order_class.name(),
        rim_tb_line_name(
            line_addr
        ),
        visit > 1 ? $sformatf(
            ", visit %0d", visit
        ) : ""
    );
  endfunction

  function string state_name();
    if (failed) return "failed";
    if (visible && !data_seen) return "held, must be committed";
    if (visible) return "visible";
    if (granted) return "granted";
    if (requested) return "requested";
    if (bound) return "refused or lost";
    return "not requested";
  endfunction
endclass

// One AXI write or read burst
class rim_tb_axi_txn;
  static int unsigned next_uid = 0;

  // Header fields chosen by randomize
  rand bit [7:0] id;
  rand int unsigned stream;
  rand int unsigned page;
  rand int unsigned offset;
  rand int unsigned len;
  rand int unsigned size;
  rand int unsigned burst_pick;
  rand int unsigned burst_code;
  rand int unsigned class_pick;
  rand int unsigned narrow_pick;

  // Knobs the constraints read
  int unsigned max_size = 6;
  int unsigned id_count = 4;
  int unsigned stream_count = 4;
  int unsigned page_count = 4;
  int unsigned pct_fixed = 5;
  int unsigned pct_wrap = 10;
  int unsigned pct_narrow = 20;
  int unsigned max_bytes = 1024;

  constraint c_ranges {
    id < id_count;
    stream < stream_count;
    page < page_count;
    offset < 4096;
    len < 256;
    size <= max_size;
    burst_pick < 100;
    class_pick < 100;
    narrow_pick < 100;
  }

  constraint c_narrow {(narrow_pick >= pct_narrow) -> size == max_size;}

  constraint c_burst {
    (burst_pick < pct_fixed) -> burst_code == 0;
    (burst_pick >= pct_fixed && burst_pick < pct_fixed + pct_wrap) -> burst_code == 2;
    (burst_pick >= pct_fixed + pct_wrap) -> burst_code == 1;
    (burst_code == 0) -> len < 16;
    (burst_code == 2) ->
    ((len == 1 || len == 3 || len == 7 || len == 15) && (offset & ((32'd1 << size) - 1)) == 0);
    (burst_code == 1) -> ((offset & ~((32'd1 << size) - 1)) + ((len + 1) << size) <= 4096);
    ((len + 1) << size) <= max_bytes;
  }

  // Transaction as driven
  int unsigned uid;
  bit is_write;
  rim_pkg::addr_t addr;
  rim_pkg::axi_burst_e burst;
  logic [1:0] burst_bits;
  rim_pkg::axi_user_t user;
  rim_pkg::axi_atop_t atop;
  rim_pkg::order_class_e order_class;
  rim_pkg::beat_data_t wdata[$];
  rim_pkg::beat_strb_t wstrb[$];
  rim_pkg::beat_poison_t wuser[$];
  bit wlast_flip;

  // Expected outcome
  rim_tb_piece pieces[$];
  rim_tb_piece beat_pieces[$];
  bit expect_error;
  bit may_fail;
  bit must_fail;
  string error_kind;

  // Progress
  cycle_t issue_cycle;
  cycle_t accept_cycle;
  cycle_t w_start_cycle;
  int unsigned w_delay;
  int unsigned w_beat_gap;
  cycle_t w_next_beat;
  cycle_t first_r_cycle;
  cycle_t answer_cycle;
  int unsigned beats_done;
  bit accepted;
  bit answered;
  bit r_done;
  bit error_beat_seen;
  rim_pkg::axi_resp_e resp_seen;

  // R beat of an atomic as it came
  rim_pkg::beat_data_t r_data;
  rim_pkg::beat_poison_t r_user;

  function new();
    uid = next_uid++;
  endfunction

  function int unsigned beats();
    return len + 1;
  endfunction

  function bit is_atomic();
    return is_write && atop != '0;
  endfunction

  // Whether the atomic returns its original value on R
  function bit atomic_returns_data();
    return is_atomic() && atop[5:4] != rim_pkg::AtopStore;
  endfunction

  // Line offset and size of the value an atomic compares, loads or swaps
  function void atomic_value(output int unsigned value_offset, output int unsigned value_bytes);
    value_offset = int'(addr[rim_pkg::LineOffsetWidth-1:0]);
    value_bytes  = 1 << size;
    if (atop == rim_pkg::AtopCompare) begin
      value_bytes = value_bytes / 2;
    end
  endfunction

  // Line words that hold the value an atomic compares, loads or swaps
  function rim_pkg::line_poison_t atomic_words();
    rim_pkg::line_poison_t words;
    int unsigned o;
    int unsigned n;
    words = '0;
    atomic_value(o, n);
    for (int unsigned k = 0; k < n; k++) begin
      words[(o+k)/8] = 1'b1;
    end
    return words;
  endfunction

  // Whether any W-beat word of the atomic's outbound data is poisoned
  // The operand words are the AWSIZE bytes at AWADDR aligned down to AWSIZE.
  function bit atomic_operand_poisoned();
    int unsigned window;
    window = int'(addr % data_bytes()) & ~((1 << size) - 1);
    for (int unsigned k = 0; k < (1 << size); k++) begin
      if (wuser[0][(window+k)/8]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Line words whose poison after the atomic does not depend on the line's
  // An eight-byte AtomicSwap replaces its word with the operand, and a
  // poisoned operand poisons every result word.
  function rim_pkg::line_poison_t atomic_poison_known();
    if (atomic_operand_poisoned() || (atop == rim_pkg::AtopSwap && size == 3)) begin
      return atomic_words();
    end
    return '0;
  endfunction

  // Line poison after the atomic from the line poison before it
  function rim_pkg::line_poison_t atomic_result_poison(rim_pkg::line_poison_t original);
    rim_pkg::line_poison_t words;
    rim_pkg::line_poison_t result;
    bit operand;
    words   = atomic_words();
    operand = atomic_operand_poisoned();
    result  = original;

    // Drop the original poison of a whole swapped word
    if (atop == rim_pkg::AtopSwap && size == 3) begin
      return (original & ~words) | (operand ? words : '0);
    end

    // Poison every compared word if one of them is
    if (atop == rim_pkg::AtopCompare) begin
      if (operand || (original & words) != '0) begin
        result = result | words;
      end
      return result;
    end

    // Keep the original poison and add the operand's
    return operand ? result | words : result;
  endfunction

  // Result words whose data depends on original words lost to an ECC error
  // The ALU writes the whole line back, so a lost word outside the value is
  // copied into the result. An eight-byte AtomicSwap leaves nothing of its
  // original word, and a lost word under an AtomicCompare decides the
  // compare, so every compared word then depends on it.
  function rim_pkg::line_poison_t atomic_lost_words(rim_pkg::line_poison_t lost);
    rim_pkg::line_poison_t words;
    words = atomic_words();
    if ((lost & words) == '0) begin
      return lost;
    end
    if (atop == rim_pkg::AtopSwap && size == 3) begin
      return lost & ~words;
    end
    if (atop == rim_pkg::AtopCompare) begin
      return lost | words;
    end
    return lost;
  endfunction

  // Operand byte k of the atomic's W beat, counted from a line offset
  local function byte operand_byte(int unsigned line_offset);
    rim_pkg::addr_t byte_addr;
    byte_addr = {addr[rim_pkg::AddrWidth-1:rim_pkg::LineOffsetWidth], 6'(line_offset)};
    return wdata[0][8*int'(byte_addr%data_bytes())+:8];
  endfunction

  // Atomic result line from the original line
  function rim_pkg::line_data_t atomic_result(rim_pkg::line_data_t original);
    rim_pkg::line_data_t result;
    int unsigned o;
    int unsigned n;
    int unsigned window;
    int unsigned other;
    bit big;
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] r;
    bit [63:0] sign;
    bit equal;
    result = original;
    atomic_value(o, n);

    // Compare and swap the half at AWADDR
    if (atop == rim_pkg::AtopCompare) begin
      window = o & ~((2 * n) - 1);
      other  = (o == window) ? window + n : window;
      equal  = 1'b1;
      for (int unsigned k = 0; k < n; k++) begin
        if (original[8*(o+k)+:8] != operand_byte(o + k)) begin
          equal = 1'b0;
        end
      end
      if (equal) begin
        for (int unsigned k = 0; k < n; k++) begin
          result[8*(o+k)+:8] = operand_byte(other + k);
        end
      end
      return result;
    end
    if (atop == rim_pkg::AtopSwap) begin
      for (int unsigned k = 0; k < n; k++) begin
        result[8*(o+k)+:8] = operand_byte(o + k);
      end
      return result;
    end

    // Arithmetic and logic on an n-byte integer
    big = atop[3];
    a   = '0;
    b   = '0;
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned pos;
      pos = big ? n - 1 - k : k;
      a[8*pos+:8] = original[8*(o+k)+:8];
      b[8*pos+:8] = operand_byte(o + k);
    end
    sign = 64'h1 << (8 * n - 1);
    case (rim_pkg::atom_op_e'(atop[2:0]))
      rim_pkg::ATOM_ADD: r = a + b;
      rim_pkg::ATOM_CLR: r = a & ~b;
      rim_pkg::ATOM_EOR: r = a ^ b;
      rim_pkg::ATOM_SET: r = a | b;
      rim_pkg::ATOM_SMAX: r = ((a ^ sign) > (b ^ sign)) ? a : b;
      rim_pkg::ATOM_SMIN: r = ((a ^ sign) < (b ^ sign)) ? a : b;
      rim_pkg::ATOM_UMAX: r = (a > b) ? a : b;
      default: r = (a < b) ? a : b;
    endcase
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned pos;
      pos = big ? n - 1 - k : k;
      result[8*(o+k)+:8] = r[8*pos+:8];
    end
    return result;
  endfunction

  function int unsigned data_bytes();
    return rim_pkg::DataWidth / 8;
  endfunction

  // Address of beat i as AXI defines it
  function rim_pkg::addr_t beat_addr(int unsigned i);
    rim_pkg::addr_t nbytes;
    rim_pkg::addr_t aligned;
    rim_pkg::addr_t total;
    rim_pkg::addr_t low;
    rim_pkg::addr_t a;
    nbytes  = rim_pkg::addr_t'(1) << size;
    aligned = addr & ~(nbytes - 1);
    case (burst_bits)
      2'b00:   return addr;
      2'b10: begin
        total = nbytes * (len + 1);
        low = (addr / total) * total;
        a = addr + nbytes * i;
        if (a >= low + total) begin
          a = a - total;
        end
        return a;
      end
      default: return (i == 0) ? addr : aligned + nbytes * i;
    endcase
  endfunction

  // Byte lanes a beat may use, lowest and highest
  function void beat_lanes(int unsigned i, output int unsigned low, output int unsigned high);
    rim_pkg::addr_t a;
    rim_pkg::addr_t nbytes;
    int unsigned db;
    db = data_bytes();
    a = beat_addr(i);
    nbytes = rim_pkg::addr_t'(1) << size;
    low = int'(a % db);
    high = int'((a & ~(nbytes - 1)) % db) + int'(nbytes) - 1;
  endfunction

  // Bus-aligned byte address of a beat
  function rim_pkg::addr_t beat_base(int unsigned i);
    return beat_addr(i) & ~rim_pkg::addr_t'(data_bytes() - 1);
  endfunction

  function string name();
    return $sformatf(
        "%s %0d (id %0d, stream %0d, addr 0x%0h, len %0d, size %0d, %s, %s)",
        is_write ? "write" : "read",
        uid,
        id,
        user.stream,
        addr,
        len,
        size,
        burst_bits == 2'b00 ? "FIXED" : burst_bits == 2'b10 ? "WRAP" :
                     burst_bits == 2'b01 ? "INCR" : "reserved",
        order_class.name()
    );
  endfunction

  // Find or add the piece of a line, in first-touch order
  // A write has one piece per line. A read has one per visit of a line, so
  // only its newest piece is reused, and a WRAP read that comes back to its
  // start line gets a second piece there.
  local function rim_tb_piece piece_of(rim_pkg::line_addr_t line_addr);
    rim_tb_piece p;
    if (!is_write && pieces.size() != 0 && pieces[$].line_addr == line_addr) begin
      return pieces[$];
    end
    foreach (pieces[k]) begin
      if (is_write && pieces[k].line_addr == line_addr) begin
        return pieces[k];
      end
    end
    p = new();
    p.txn = this;
    p.line_addr = line_addr;
    foreach (pieces[k]) begin
      if (pieces[k].line_addr == line_addr) begin
        p.visit++;
      end
    end
    p.stream = user.stream;
    p.id = id;
    p.order_class = order_class;
    p.kind = is_write ? rim_pkg::KIND_WRITE_PARTIAL : rim_pkg::KIND_READ;
    p.mask = '0;
    p.data = '0;
    p.wpoison = '0;
    pieces.push_back(p);
    return p;
  endfunction

  // Cut the burst into line pieces and merge its beats
  function void build_pieces();
    int unsigned low;
    int unsigned high;
    rim_pkg::addr_t base;
    rim_pkg::addr_t byte_addr;
    rim_pkg::line_addr_t line_addr;
    rim_pkg::line_addr_t last_line;
    rim_tb_piece p;
    int unsigned ob;
    int unsigned word;
    int unsigned beat_word;
    bit [rim_pkg::WordsPerLine-1:0] touched;

    pieces.delete();
    beat_pieces.delete();
    for (int unsigned i = 0; i < beats(); i++) begin
      beat_lanes(i, low, high);
      base = beat_base(i);

      // Touch every line the beat's lanes fall in
      for (int unsigned j = low; j <= high; j++) begin
        byte_addr = base + j;
        void'(piece_of(byte_addr[rim_pkg::AddrWidth-1:rim_pkg::LineOffsetWidth]));
      end

      // Note the read piece of the beat, whose line holds all its lanes
      if (!is_write) begin
        beat_pieces.push_back(pieces[$]);
        continue;
      end

      // Merge strobed bytes, later beats over earlier ones
      foreach (pieces[k]) begin
        p = pieces[k];
        touched = '0;
        for (int unsigned j = low; j <= high; j++) begin
          byte_addr = base + j;
          if (byte_addr[rim_pkg::AddrWidth-1:rim_pkg::LineOffsetWidth] != p.line_addr) begin
            continue;
          end
          ob = int'(byte_addr[rim_pkg::LineOffsetWidth-1:0]);
          if (wstrb[i][j]) begin
            p.mask[ob] = 1'b1;
            p.data[8*ob+:8] = wdata[i][8*j+:8];
            touched[ob/8] = 1'b1;
          end
        end

        // Apply the W-poison rule word by word
        for (int unsigned w = 0; w < rim_pkg::WordsPerLine; w++) begin
          bit all_bytes;
          bit poison_bit;
          if (!touched[w]) begin
            continue;
          end
          all_bytes  = 1'b1;
          poison_bit = 1'b0;
          for (int unsigned b = 0; b < 8; b++) begin
            byte_addr = {p.line_addr, 6'(8 * w + b)};
            if (byte_addr < base || byte_addr >= base + data_bytes()) begin
              all_bytes = 1'b0;
              continue;
            end
            ob = int'(byte_addr - base);
            if (ob < low || ob > high || !wstrb[i][ob]) begin
              all_bytes = 1'b0;
            end
            beat_word  = ob / 8;
            poison_bit = wuser[i][beat_word];
          end
          if (all_bytes) begin
            p.wpoison[w] = poison_bit;
          end else begin
            p.wpoison[w] = p.wpoison[w] | poison_bit;
          end
        end
      end
    end

    // List the start line of a wrapping write last
    // A WRAP burst that starts inside a line comes back to that line with its
    // last beats, and the bridge lists the line's piece only once both visits
    // are merged.
    byte_addr = beat_addr(beats() - 1);
    last_line = byte_addr[rim_pkg::AddrWidth-1:rim_pkg::LineOffsetWidth];
    if (is_write && burst_bits == 2'b10 && pieces.size() > 1 &&
        pieces[0].line_addr == last_line) begin
      pieces.push_back(pieces.pop_front());
    end

    foreach (pieces[k]) begin
      if (is_write && pieces[k].mask == '1) begin
        pieces[k].kind = rim_pkg::KIND_WRITE_FULL;
      end
    end

    // An atomic is one piece on the line of AWADDR
    if (is_atomic()) begin
      pieces.delete();
      beat_pieces.delete();
      void'(piece_of(addr[rim_pkg::AddrWidth-1:rim_pkg::LineOffsetWidth]));
      pieces[0].kind = rim_pkg::KIND_ATOMIC;
      pieces[0].mask = '0;
    end
  endfunction

  // Whether a read comes back to a line it left, which gives that line two pieces
  function bit revisits_line();
    if (is_write) begin
      return 1'b0;
    end
    foreach (pieces[k]) begin
      for (int unsigned m = k + 1; m < pieces.size(); m++) begin
        if (pieces[m].line_addr == pieces[k].line_addr) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Fill the W beats of a write
  function void fill_payload(rim_tb_rng rng, int unsigned pct_partial, int unsigned pct_poison,
                             bit cpu_lines);
    int unsigned low;
    int unsigned high;
    rim_pkg::addr_t byte_addr;
    rim_pkg::beat_data_t data;
    rim_pkg::beat_strb_t strb;
    rim_pkg::beat_poison_t poison;
    bit partial;

    wdata.delete();
    wstrb.delete();
    wuser.delete();
    for (int unsigned i = 0; i < beats(); i++) begin
      beat_lanes(i, low, high);
      for (int w = 0; w < rim_pkg::BeatWords; w++) begin
        data[64*w+:64] = rng.next64();
      end
      partial = rng.chance(pct_partial);
      strb = '0;
      for (int unsigned j = low; j <= high; j++) begin
        strb[j]   = partial ? rng.next64() % 4 != 0 : 1'b1;
        byte_addr = beat_base(i) + j;

        // Leave the CPU lanes of shared lines alone
        if (cpu_lines && rim_tb_is_cpu_line(
                byte_addr[rim_pkg::AddrWidth-1:rim_pkg::LineOffsetWidth]
            ) && byte_addr[rim_pkg::LineOffsetWidth-1:0] >= CpuLaneBase) begin
          strb[j] = 1'b0;
        end
      end
      poison = '0;
      if (pct_poison != 0) begin
        for (int w = 0; w < rim_pkg::BeatWords; w++) begin
          if (strb[8*w+:8] != '0 && rng.chance(pct_poison)) begin
            poison[w] = 1'b1;
          end
        end
      end
      wdata.push_back(data);
      wstrb.push_back(strb);
      wuser.push_back(poison);
    end
  endfunction
endclass
