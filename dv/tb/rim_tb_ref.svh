// Transaction-level reference model

// Reference state of one line
class rim_tb_line;
  rim_pkg::line_addr_t line_addr;
  rim_pkg::line_mask_t lanes;
  rim_tb_piece pieces[$];
  rim_tb_piece served[$];
  rim_tb_piece read_log[$];
  rim_pkg::line_data_t ver_data[$];
  rim_pkg::line_poison_t ver_poison[$];
  rim_tb_piece ver_piece[$];
  rim_pkg::line_mask_t ver_unknown[$];
  rim_pkg::line_poison_t ver_poison_unknown[$];
  bit [15:0] cpu_value[NumCpus];
  bit cpu_written[NumCpus];

  function int unsigned last_version();
    return ver_data.size() - 1;
  endfunction

  // Byte lanes of a version that are compared
  function rim_pkg::line_mask_t known_lanes(int unsigned version);
    return lanes & ~ver_unknown[version];
  endfunction

  // Whether any compared byte of a version is unknown
  function bit has_unknown(int unsigned version);
    return (lanes & ver_unknown[version]) != '0 || ver_poison_unknown[version] != '0;
  endfunction
endclass

class rim_tb_ref;
  rim_tb_cfg cfg;
  rim_tb_line lines[rim_pkg::line_addr_t];
  rim_tb_piece pending[int][$];
  rim_tb_piece recent[int][$];
  rim_pkg::line_addr_t shared_lines[$];
  rim_tb_piece fencing[int][$];
  longint unsigned seq_next = 1;
  longint unsigned cpu_seen[NumCpus][64];

  // Statistics
  cycle_t visible_at[$];
  int unsigned inferred_commits;
  int unsigned pc_loads;
  int unsigned pc_checked;
  int unsigned ordering_errors;
  int unsigned passed_reads;
  int unsigned swapped_reads;
  int unsigned reads_passing_writes;
  int unsigned writes_passing_reads;
  int unsigned reads_passing_reads;
  int unsigned reads_checked;
  int unsigned reads_ranged;
  int unsigned reads_older;
  int unsigned reads_newer;
  int unsigned reads_other_stream;

  function new(rim_tb_cfg cfg);
    this.cfg = cfg;
    foreach (cpu_seen[c, s]) begin
      cpu_seen[c][s] = 0;
    end
  endfunction

  function rim_tb_line get_line(rim_pkg::line_addr_t line_addr);
    rim_tb_line ln;
    if (lines.exists(line_addr)) begin
      return lines[line_addr];
    end
    ln = new();
    ln.line_addr = line_addr;
    ln.lanes = '1;
    if (cfg.cpu_lines && rim_tb_is_cpu_line(line_addr)) begin
      for (int b = CpuLaneBase; b < rim_pkg::LineBytes; b++) begin
        ln.lanes[b] = 1'b0;
      end
      shared_lines.push_back(line_addr);
    end
    ln.ver_data.push_back(rim_tb_initial_line(line_addr));
    ln.ver_poison.push_back('0);
    ln.ver_piece.push_back(null);
    ln.ver_unknown.push_back('0);
    ln.ver_poison_unknown.push_back('0);
    lines[line_addr] = ln;
    return ln;
  endfunction

  // Bytes a piece writes whatever the line held before
  // An atomic's result depends on the bytes it replaces, so it makes no
  // unknown byte known again.
  function rim_pkg::line_mask_t cleared_bytes(rim_tb_piece p);
    if (p == null || p.kind == rim_pkg::KIND_ATOMIC) begin
      return '0;
    end
    return p.mask;
  endfunction

  // Unknown bytes after a piece, from those before it
  // Every result byte of an atomic depends on every byte it replaces, through
  // the compare or the carry, so one unknown byte makes all of them unknown.
  function rim_pkg::line_mask_t next_unknown(rim_tb_piece p, rim_pkg::line_mask_t unknown);
    if (p != null && p.kind == rim_pkg::KIND_ATOMIC && (touched_bytes(p) & unknown) != '0) begin
      return unknown | touched_bytes(p);
    end
    return unknown & ~cleared_bytes(p);
  endfunction

  // Bytes a write or atomic may change
  function rim_pkg::line_mask_t touched_bytes(rim_tb_piece p);
    rim_pkg::line_mask_t bytes;
    int unsigned offset;
    int unsigned count;
    if (p.kind != rim_pkg::KIND_ATOMIC) begin
      return p.mask;
    end
    bytes = '0;
    p.txn.atomic_value(offset, count);
    for (int unsigned k = 0; k < count; k++) begin
      bytes[offset+k] = 1'b1;
    end
    return bytes;
  endfunction

  // Words whose poison a write or atomic sets whatever the line's poison was
  function rim_pkg::line_poison_t known_poison_words(rim_tb_piece p);
    rim_pkg::line_poison_t words;
    words = '0;
    if (p == null) begin
      return words;
    end
    if (p.kind == rim_pkg::KIND_ATOMIC) begin
      return p.txn.atomic_poison_known();
    end
    for (int w = 0; w < rim_pkg::WordsPerLine; w++) begin
      words[w] = p.mask[8*w+:8] == 8'hFF || (p.mask[8*w+:8] != 8'h00 && p.wpoison[w]);
    end
    return words;
  endfunction

  // Words whose poison a write or atomic may change
  function rim_pkg::line_poison_t touched_poison_words(rim_tb_piece p);
    rim_pkg::line_poison_t words;
    words = '0;
    if (p.kind == rim_pkg::KIND_ATOMIC) begin
      return p.txn.atomic_words();
    end
    for (int w = 0; w < rim_pkg::WordsPerLine; w++) begin
      words[w] = p.mask[8*w+:8] != 8'h00;
    end
    return words;
  endfunction

  // Words of unknown poison after a piece, from those before it
  // An AtomicCompare poisons all its words when one of them is poisoned, so
  // one word of unknown poison makes all of them unknown.
  function rim_pkg::line_poison_t next_poison_unknown(rim_tb_piece p,
                                                      rim_pkg::line_poison_t unknown);
    rim_pkg::line_poison_t words;
    if (p != null && p.kind == rim_pkg::KIND_ATOMIC) begin
      words = p.txn.atomic_words();
      if (p.txn.atop == rim_pkg::AtopCompare && (unknown & words) != '0) begin
        unknown = unknown | words;
      end
    end
    return unknown & ~known_poison_words(p);
  endfunction

  // Line poison after a piece, from the poison before it
  function rim_pkg::line_poison_t next_poison(rim_tb_piece p, rim_pkg::line_poison_t poison);
    if (p == null) begin
      return poison;
    end
    if (p.kind == rim_pkg::KIND_ATOMIC) begin
      return p.txn.atomic_result_poison(poison);
    end
    return rim_tb_merge_poison(poison, p.wpoison, p.mask);
  endfunction

  // Stop comparing the bytes of a write or atomic that may not have happened
  // Its bytes and the poison of its words are unknown from its version on,
  // until a later write of the line gives them again.
  function void mark_unknown(rim_tb_piece p, string how);
    rim_tb_line ln;
    rim_pkg::line_mask_t bytes;
    rim_pkg::line_poison_t words;
    if (p == null || !p.is_write() || !lines.exists(p.line_addr)) begin
      return;
    end
    ln = lines[p.line_addr];
    if (p.version < 1 || p.version > ln.last_version() || ln.ver_piece[p.version] != p) begin
      return;
    end
    // Take the poison of a fill too, which only the piece's write-back carries
    bytes = touched_bytes(p);
    words = touched_poison_words(p) | (ln.ver_poison[p.version] ^ ln.ver_poison[p.version-1]);
    rim_tb_log::note($sformatf(
                     "reference: bytes 0x%0h of %s unknown from version %0d (%s)",
                     bytes,
                     rim_tb_line_name(
                         p.line_addr
                     ),
                     p.version,
                     how
                     ));
    for (int v = p.version; v <= ln.last_version(); v++) begin
      if (v > p.version) begin
        bytes = next_unknown(ln.ver_piece[v], bytes);
        words = next_poison_unknown(ln.ver_piece[v], words);
      end
      if (bytes == '0 && words == '0) begin
        break;
      end
      ln.ver_unknown[v] = ln.ver_unknown[v] | bytes;
      ln.ver_poison_unknown[v] = ln.ver_poison_unknown[v] | words;
    end
  endfunction

  function void ordering_error(string message);
    ordering_errors++;
    rim_tb_log::error("order", message);
  endfunction

  // Write burst accepted on AW
  function void accept_write(rim_tb_axi_txn txn);
    rim_tb_line  ln;
    rim_tb_piece p;
    if (txn.expect_error) begin
      return;
    end
    foreach (txn.pieces[k]) begin
      p = txn.pieces[k];
      p.seq = seq_next++;
      ln = get_line(p.line_addr);
      ln.pieces.push_back(p);
      if (p.kind == rim_pkg::KIND_ATOMIC) begin
        ln.ver_data.push_back(txn.atomic_result(ln.ver_data[$]));
      end else begin
        ln.ver_data.push_back(rim_tb_merge(ln.ver_data[$], p.data, p.mask));
      end
      ln.ver_poison.push_back(next_poison(p, ln.ver_poison[$]));
      ln.ver_unknown.push_back(next_unknown(p, ln.ver_unknown[$]));
      ln.ver_poison_unknown.push_back(next_poison_unknown(p, ln.ver_poison_unknown[$]));
      ln.ver_piece.push_back(p);
      p.version = ln.last_version();
      rim_tb_log::note($sformatf(
                       "reference: %s of %s is version %0d", p.name(), txn.name(), p.version));
      pending[p.stream].push_back(p);
      if (p.order_class == rim_pkg::ORDER_ORDERED) begin
        recent[p.stream].push_back(p);
        if (recent[p.stream].size() > 64) begin
          void'(recent[p.stream].pop_front());
        end
      end
    end
    predict(txn);
  endfunction

  // Read burst accepted on AR
  function void accept_read(rim_tb_axi_txn txn);
    rim_tb_line  ln;
    rim_tb_piece p;
    if (txn.expect_error) begin
      return;
    end
    foreach (txn.pieces[k]) begin
      p = txn.pieces[k];
      p.seq = seq_next++;
      ln = get_line(p.line_addr);
      ln.pieces.push_back(p);
      p.version = ln.last_version();
      p.floor_version = arrival_floor(ln, p);
      rim_tb_log::note(
          $sformatf(
          "reference: %s of %s reads from version %0d", p.name(), txn.name(), p.floor_version));
    end
    predict(txn);
  endfunction

  // Newest version a read must return at least, fixed at its AR
  // The read comes after every earlier write of its own stream. A write that
  // has requested or left the line took its tracker before the read did, so
  // the read is chained behind it.
  local function int arrival_floor(rim_tb_line ln, rim_tb_piece p);
    rim_tb_piece w;
    for (int v = ln.last_version(); v > 0; v--) begin
      w = ln.ver_piece[v];
      if (w.stream == p.stream || w.bound || w.done || w.data_seen) begin
        return v;
      end
    end
    return 0;
  endfunction

  // Whether q must be visible before p
  function bit orders_before(rim_tb_piece q, rim_tb_piece p);
    if (!p.is_write()) begin
      return 1'b1;
    end
    case (p.order_class)
      rim_pkg::ORDER_ORDERED: return 1'b1;
      rim_pkg::ORDER_ID_ORDERED: return q.id == p.id;
      default: return 1'b0;
    endcase
  endfunction

  // Check that every earlier write p waits for is visible
  // A held line of an earlier write counts, because that write may already
  // be committed. It is then owed: it must leave the bridge with its data.
  function void check_preds(rim_tb_piece p, string what);
    rim_tb_piece q;
    if (!pending.exists(p.stream)) begin
      return;
    end
    for (int k = 0; k < pending[p.stream].size(); k++) begin
      q = pending[p.stream][k];
      if (q.seq >= p.seq) begin
        break;
      end
      if (q.escalated && q.visible && !q.final_comp && orders_before(q, p)) begin
        ordering_error($sformatf(
                       "%s of %s before the Comp of the WritePtl of earlier %s reached the bridge",
                       what,
                       p.name(),
                       q.name()
                       ));
      end
      if (q.visible || q.failed || !orders_before(q, p)) begin
        continue;
      end
      if (q.granted) begin
        q.visible = 1'b1;
        q.must_commit = 1'b1;
        inferred_commits++;
        check_preds(q, "inferred commit");
      end else begin
        ordering_error(
            $sformatf("%s of %s while earlier %s is %s", what, p.name(), q.name(), q.state_name()));
      end
    end
    while (pending[p.stream].size() != 0 &&
           ((pending[p.stream][0].visible && !(pending[p.stream][0].escalated &&
                                                !pending[p.stream][0].final_comp)) ||
            pending[p.stream][0].failed)) begin
      void'(pending[p.stream].pop_front());
    end
  endfunction

  // A piece that fails and fences its stream
  // The piece may still wait for its AW. Every piece of the stream accepted
  // after it is predicted against it until software clears the fence.
  function void fence(rim_tb_piece failing);
    rim_tb_log::note($sformatf("reference: %s fences stream %0d", failing.name(), failing.stream));
    failing.must_fail = 1'b1;
    fencing[failing.stream].push_back(failing);
  endfunction

  // Software cleared the fence of a stream
  function void clear_fence(int unsigned stream);
    fencing.delete(stream);
  endfunction

  // A hardware reset clears every fence
  function void clear_fences();
    fencing.delete();
  endfunction

  // Response of a later piece of a fenced stream
  // Later entries of the failing piece's stream list and pair list fail at
  // their permission, and relaxed writes and atomics never check the fence.
  // An ID-ordered entry of another pair fails only if its permission comes
  // after the fence is set, which the Errors chapter (Fences) leaves free
  // between the failure and the pop of the failing entry. One that was
  // already visible when the failure was injected is performed.
  local function void predict_piece(rim_tb_piece q, rim_tb_piece failing);
    if (q == failing) begin
      q.must_fail = 1'b1;
      return;
    end
    if (failing.seq == 0 || q.seq == 0 || q.seq < failing.seq) begin
      return;
    end
    if (!q.is_write()) begin
      q.must_fail = 1'b1;
      return;
    end
    case (q.order_class)
      rim_pkg::ORDER_ORDERED: q.must_fail = 1'b1;
      rim_pkg::ORDER_ID_ORDERED: begin
        if (q.id == failing.id) begin
          q.must_fail = 1'b1;
        end else if (!q.visible && !q.data_seen) begin
          q.may_fail = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  // Predict the answer of a transaction from the fences of its stream
  function void predict(rim_tb_axi_txn txn);
    int unsigned must;
    int unsigned may;
    if (txn.expect_error || txn.answered || txn.pieces.size() == 0 || !fencing.exists(
            txn.pieces[0].stream
        )) begin
      return;
    end
    must = 0;
    may  = 0;
    foreach (txn.pieces[k]) begin
      foreach (fencing[txn.pieces[k].stream][f]) begin
        predict_piece(txn.pieces[k], fencing[txn.pieces[k].stream][f]);
      end
      must += txn.pieces[k].must_fail;
      may += txn.pieces[k].may_fail && !txn.pieces[k].must_fail;
    end

    // A write answers SLVERR if any piece failed, a read per beat
    if (must != 0 && (txn.is_write || must == txn.pieces.size())) begin
      txn.must_fail = 1'b1;
    end else if (must != 0 || may != 0) begin
      txn.may_fail = 1'b1;
    end
    if (must != 0 || may != 0) begin
      foreach (txn.pieces[k]) begin
        txn.pieces[k].retry_may_end = 1'b1;
      end
      rim_tb_log::note($sformatf(
                       "reference: %s predicted %s behind a fence",
                       txn.name(),
                       txn.must_fail ? "to fail" : "free to fail"
                       ));
    end
  endfunction

  // Whether a request's opcode suits a piece's kind
  function bit request_fits(rim_tb_piece p, rim_pkg::req_opcode_e opcode);
    case (p.kind)
      rim_pkg::KIND_READ: return opcode == rim_pkg::REQ_READ_ONCE;
      rim_pkg::KIND_WRITE_FULL:
      return opcode == rim_pkg::REQ_MAKE_UNIQUE || opcode == rim_pkg::REQ_WRITE_PTL;
      rim_pkg::KIND_WRITE_PARTIAL:
      return opcode == rim_pkg::REQ_READ_UNIQUE || opcode == rim_pkg::REQ_WRITE_PTL;
      default: return opcode == rim_pkg::REQ_READ_UNIQUE;
    endcase
  endfunction

  // Whether piece a, which arrived first, takes its tracker before piece q
  // Collision chains follow allocation order. Writes are split in AW order,
  // because W beats come in that order. A read waits until every earlier AW
  // of its stream is split, and an AW until every earlier AR of its stream
  // is, so pieces of one stream keep their order. Reads of one ARID are split
  // in arrival order. Every other pair may take its trackers either way: a
  // read of another ARID can pass a read held aside, a write's piece waits for
  // its last W beat and for a write tracker while reads of other streams are
  // split, and a read piece waits for a read tracker while writes are.
  function bit allocated_first(rim_tb_piece a, rim_tb_piece q);
    if (a.txn == q.txn || (a.is_write() && q.is_write())) begin
      return 1'b1;
    end
    if (!a.is_write() && !q.is_write()) begin
      return a.txn.id == q.txn.id;
    end
    return a.stream == q.stream;
  endfunction

  // Whether a piece may send the next request of its line
  // It may not while a piece that took its tracker first is unfinished,
  // because it is then chained behind that piece.
  local function bit may_request(rim_tb_line ln, rim_tb_piece q);
    foreach (ln.pieces[k]) begin
      if (ln.pieces[k].seq < q.seq && !ln.pieces[k].failed && allocated_first(
              ln.pieces[k], q
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Whether every earlier write that a piece waits for is visible, or granted
  function bit preds_ready(rim_tb_piece p, bit granted_too = 1'b1);
    rim_tb_piece q;
    if (!pending.exists(p.stream)) begin
      return 1'b1;
    end
    foreach (pending[p.stream][k]) begin
      q = pending[p.stream][k];
      if (q.seq >= p.seq) begin
        break;
      end
      if (!orders_before(q, p) || q.failed) begin
        continue;
      end
      if ((q.escalated && !q.final_comp) || !(q.visible || (granted_too && q.granted))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Piece of a line that a new request belongs to
  // The oldest piece that may request the line and suits the opcode is taken.
  // Among reads, one whose stream still owes it an earlier write cannot issue
  // its ReadOnce, so a later read that can is taken first, and a read whose
  // earlier writes are all visible goes before one that needs a commit
  // inferred for a granted write. Reads that may both request meet the same
  // line at the home, and an R beat that shows the other one was served
  // moves the line to it (see swap_reads), so no commit is inferred from a
  // ReadOnce that another read may have sent.
  local function rim_tb_piece pick_request(rim_tb_line ln, rim_pkg::req_opcode_e opcode);
    rim_tb_piece q;
    rim_tb_piece best[3];
    int rank;
    foreach (best[r]) begin
      best[r] = null;
    end
    foreach (ln.pieces[k]) begin
      q = ln.pieces[k];
      if (q.bound || q.failed || !request_fits(q, opcode) || !may_request(ln, q)) begin
        continue;
      end
      rank = (q.is_write() || preds_ready(q, 1'b0)) ? 0 : preds_ready(q) ? 1 : 2;
      if (best[rank] == null || q.seq < best[rank].seq) begin
        best[rank] = q;
      end
    end
    foreach (best[r]) begin
      if (best[r] != null) begin
        return best[r];
      end
    end
    return null;
  endfunction

  // Count the unfinished earlier pieces that a request passes
  local function void count_passes(rim_tb_line ln, rim_tb_piece q);
    rim_tb_piece a;
    bit passes_write;
    bit passes_read;
    passes_write = 1'b0;
    passes_read  = 1'b0;
    foreach (ln.pieces[k]) begin
      a = ln.pieces[k];
      if (a.seq >= q.seq || a.failed) begin
        continue;
      end
      rim_tb_log::note($sformatf("reference: %s passes the unrequested %s", q.name(), a.name()));
      passes_write |= a.is_write();
      passes_read |= !a.is_write();
    end
    if (!passes_write && !passes_read) begin
      return;
    end
    passed_reads++;
    if (q.is_write()) begin
      writes_passing_reads++;
    end else if (passes_write) begin
      reads_passing_writes++;
    end else begin
      reads_passing_reads++;
    end
  endfunction

  // Request for a line arrives at its home
  function rim_tb_piece match_request(rim_pkg::line_addr_t line_addr, int unsigned tag,
                                      rim_pkg::req_opcode_e opcode);
    rim_tb_line ln;
    rim_tb_piece head;
    bit kind_ok;
    if (!lines.exists(line_addr)) begin
      rim_tb_log::error(
          "home", $sformatf(
          "%s for %s, which no AXI piece targets", opcode.name(), rim_tb_line_name(line_addr)));
      return null;
    end
    ln = lines[line_addr];
    if (ln.pieces.size() == 0) begin
      rim_tb_log::error("home", $sformatf(
                        "%s tag 0x%0h for %s with no pending AXI piece",
                        opcode.name(),
                        tag,
                        rim_tb_line_name(
                            line_addr
                        )
                        ));
      return null;
    end

    // Take the piece that already holds the line, which only its own tag may request
    head = null;
    foreach (ln.pieces[k]) begin
      if (!ln.pieces[k].bound) begin
        continue;
      end
      if (ln.pieces[k].tag != tag) begin
        rim_tb_log::error("chain", $sformatf(
                          "%s tag 0x%0h for %s while the earlier %s (tag 0x%0h) is unfinished",
                          opcode.name(),
                          tag,
                          rim_tb_line_name(
                              line_addr
                          ),
                          ln.pieces[k].name(),
                          ln.pieces[k].tag
                          ));
        return null;
      end
      head = ln.pieces[k];
    end

    // Otherwise pick the piece that may send the line's next request
    if (head == null) begin
      head = pick_request(ln, opcode);
      if (head == null) begin
        head = ln.pieces[0];
        foreach (ln.pieces[k]) begin
          if (ln.pieces[k].seq < head.seq) begin
            head = ln.pieces[k];
          end
        end
        rim_tb_log::error("chain", $sformatf(
                          "%s tag 0x%0h for %s, which no piece of the line may send now (oldest %s)",
                          opcode.name(),
                          tag,
                          rim_tb_line_name(
                              line_addr
                          ),
                          head.name()
                          ));
      end else begin
        count_passes(ln, head);
      end
    end

    // Check the request against the piece's kind
    kind_ok = request_fits(head, opcode);
    if (!kind_ok) begin
      rim_tb_log::error("home", $sformatf("%s tag 0x%0h for %s", opcode.name(), tag, head.name()));
    end
    if (opcode == rim_pkg::REQ_WRITE_PTL && head.losses < rim_pkg::LossEscalateCount) begin
      rim_tb_log::error("escalate", $sformatf(
                        "WritePtl for %s after only %0d losses", head.name(), head.losses));
    end
    if ((opcode == rim_pkg::REQ_MAKE_UNIQUE ||
         (opcode == rim_pkg::REQ_READ_UNIQUE && head.kind != rim_pkg::KIND_ATOMIC)) &&
        head.losses >= rim_pkg::LossEscalateCount) begin
      rim_tb_log::error(
          "escalate", $sformatf(
          "%s for %s after %0d losses instead of WritePtl", opcode.name(), head.name(), head.losses
          ));
    end
    if (opcode == rim_pkg::REQ_WRITE_PTL) begin
      head.escalated = 1'b1;
    end
    head.bound = 1'b1;
    head.tag = tag;
    head.requested = 1'b1;
    head.requests++;
    if (head.requests == 1) begin
      head.request_cycle = rim_tb_log::now;
    end
    return head;
  endfunction

  // A piece's data became visible at its home
  function void mark_visible(rim_tb_piece p, string how);
    if (p.data_seen) begin
      rim_tb_log::error("home", $sformatf("%s of %s, which was already visible", how, p.name()));
      return;
    end
    p.data_seen = 1'b1;
    visible_at.push_back(rim_tb_log::now);
    if (!p.visible) begin
      p.visible = 1'b1;
      check_preds(p, how);
    end else begin
      p.must_commit = 1'b0;
    end
  endfunction

  // A held line left the bridge without data
  function void release_without_data(rim_tb_piece p, string how);
    if (p.must_commit) begin
      ordering_error($sformatf(
                     {
                       "%s released %s without data, but a later write of its stream ",
                       "or its B was already visible, so it had to be committed"
                     },
                     how,
                     p.name()
                     ));
      p.must_commit = 1'b0;
      p.visible = 1'b0;
    end
    p.granted = 1'b0;
  endfunction

  // B with OKAY for a write burst
  function void check_b(rim_tb_axi_txn txn);
    rim_tb_piece p;
    foreach (txn.pieces[k]) begin
      p = txn.pieces[k];
      if (p.escalated && !p.final_comp && !p.failed) begin
        ordering_error(
            $sformatf(
            "B of %s before the Comp of the WritePtl of %s reached the bridge", txn.name(), p.name()
            ));
      end
      if (p.visible || p.failed) begin
        continue;
      end
      if (p.granted) begin
        p.visible = 1'b1;
        p.must_commit = 1'b1;
        inferred_commits++;
        check_preds(p, "inferred commit at B");
      end else begin
        ordering_error(
            $sformatf(
            "B of %s before %s is visible (it is %s)", txn.name(), p.name(), p.state_name()));
      end
    end
  endfunction

  // Oldest version of its line that a read may return
  // The floor fixed at the read's AR holds every earlier write of its stream
  // and every write that had already requested or left the line. Reads of
  // one ARID meet their line in arrival order, so a read also returns no
  // older version than an earlier read of its ARID did.
  function int read_floor(rim_tb_line ln, rim_tb_piece p);
    int floor;
    floor = p.floor_version;
    foreach (ln.read_log[k]) begin
      if (ln.read_log[k] != p && ln.read_log[k].read_data_valid &&
          ln.read_log[k].txn.id == p.txn.id && ln.read_log[k].seq < p.seq &&
          ln.read_log[k].read_version > floor) begin
        floor = ln.read_log[k].read_version;
      end
    end
    return floor;
  endfunction

  // Newest version of its line that a read may return
  // A later write of the read's own stream is chained behind the read, and so
  // is every write after it, because writes of one line keep their order.
  // Later writes of other streams may pass a read that has no tracker yet.
  function int read_ceiling(rim_tb_line ln, rim_tb_piece p);
    for (int v = 1; v <= ln.last_version(); v++) begin
      if (ln.ver_piece[v].stream == p.stream && ln.ver_piece[v].seq > p.seq) begin
        return v - 1;
      end
    end
    return ln.last_version();
  endfunction

  // Oldest version from low to high whose compared bytes and poison match
  // A write that changes no compared byte leaves two versions alike, so the
  // oldest match is kept, which raises the ARID floor of later reads least.
  function int version_within(rim_tb_line ln, rim_pkg::line_data_t data,
                              rim_pkg::line_poison_t poison, int low, int high, bit with_poison);
    for (int v = low < 0 ? 0 : low; v <= high; v++) begin
      if (rim_tb_lanes_equal(
              data, ln.ver_data[v], ln.known_lanes(v)
          ) && (!with_poison ||
                ((poison ^ ln.ver_poison[v]) & ~ln.ver_poison_unknown[v]) == '0)) begin
        return v;
      end
    end
    return -1;
  endfunction

  // Keep the served reads of a line for the ARID floor
  local function void log_read(rim_tb_line ln, rim_tb_piece p);
    foreach (ln.read_log[k]) begin
      if (ln.read_log[k] == p) begin
        return;
      end
    end
    ln.read_log.push_back(p);
    if (ln.read_log.size() > 64) begin
      void'(ln.read_log.pop_front());
    end
  endfunction

  // ReadOnce data sent by the home
  function void read_served(rim_tb_piece p, rim_pkg::line_data_t data,
                            rim_pkg::line_poison_t poison);
    rim_tb_line ln;
    int low;
    int high;
    int v;
    ln = lines[p.line_addr];
    p.read_data = data;
    p.read_poison = poison;
    p.read_data_valid = 1'b1;
    p.data_cycle = rim_tb_log::now;
    ln.served.push_back(p);
    low = read_floor(ln, p);
    high = read_ceiling(ln, p);
    v = version_within(ln, data, poison, low, high, 1'b1);
    reads_checked++;
    reads_ranged += low < high;
    if (v < 0) begin
      v = version_within(ln, data, poison, low, high, 1'b0);
      if (v >= 0) begin
        rim_tb_log::error("read", $sformatf(
                          "ReadOnce of %s: poison 0x%0h, expected 0x%0h on words 0x%0h",
                          p.name(),
                          poison,
                          ln.ver_poison[v],
                          ~ln.ver_poison_unknown[v]
                          ));
      end else begin
        rim_tb_log::error("read", $sformatf(
                          "ReadOnce of %s returns none of versions %0d to %0d of its line (newest match %0d of %0d)",
                          p.name(),
                          low,
                          high,
                          version_of(
                              ln, data
                          ),
                          ln.last_version()
                          ));
        v = high;
      end
    end
    p.read_version = v;
    log_read(ln, p);
    if (v > 0 && ln.ver_piece[v].stream != p.stream) begin
      reads_other_stream++;
    end

    // Count the reads that met the line before or after the writes that arrived around them
    reads_older += v < p.version;
    reads_newer += v > p.version;
    rim_tb_log::note($sformatf(
                     "reference: ReadOnce of %s returns version %0d (versions %0d to %0d allowed)",
                     p.name(),
                     v,
                     low,
                     high
                     ));
  endfunction

  // Served reads whose line a read may have taken instead
  // The model gives a ReadOnce to the oldest read that may send it, but any
  // read of another ARID that may also send it could have, and the home
  // serves either with the same line. An R beat then shows which read the
  // line went to. A read may take the line served for q if it was accepted
  // before q's request and the served version lies within its own bounds,
  // and q may take the read's line in turn under the same rules.
  function void swap_candidates(rim_tb_piece p, ref rim_tb_piece found[$]);
    rim_tb_line  ln;
    rim_tb_piece q;
    int          low;
    int          high;
    found.delete();
    ln = lines[p.line_addr];

    // Drop lines that are claimed or whose reads are answered
    for (int k = ln.served.size() - 1; k >= 0; k--) begin
      q = ln.served[k];
      if (q.read_claimed || q.failed || q.txn.answered) begin
        ln.served.delete(k);
      end
    end
    // Let a read that the link reset failed take a line served before the reset
    // The reset fails the read to which the model gave no finished ReadOnce,
    // but an OKAY beat shows that the bridge sent that ReadOnce for this read.
    if (p.read_claimed || (p.failed && !p.reset_failed)) begin
      return;
    end
    low  = read_floor(ln, p);
    high = read_ceiling(ln, p);
    foreach (ln.served[k]) begin
      q = ln.served[k];
      if (q == p || !q.done || q.kind != rim_pkg::KIND_READ || q.txn == p.txn ||
          q.txn.id == p.txn.id || p.txn.accept_cycle > q.request_cycle ||
          version_within(
              ln, q.read_data, q.read_poison, low, high, 1'b1
          ) < 0) begin
        continue;
      end
      if (p.read_data_valid && (q.txn.accept_cycle > p.request_cycle || version_within(
              ln, p.read_data, p.read_poison, read_floor(ln, q), read_ceiling(ln, q), 1'b1
          ) < 0)) begin
        continue;
      end
      found.push_back(q);
    end
  endfunction

  // Give the line served for q to p, and q the state p had
  function void swap_reads(rim_tb_piece p, rim_tb_piece q);
    rim_tb_piece held;
    rim_tb_line  ln;
    int          v;
    ln = lines[p.line_addr];
    rim_tb_log::info($sformatf("reference: %s returns the line served for %s", p.name(), q.name()));
    swapped_reads++;
    held = new();
    copy_request(held, p);
    copy_request(p, q);
    copy_request(q, held);

    // Keep the unfinished one of the two among the line's pieces
    foreach (ln.pieces[k]) begin
      if (ln.pieces[k] == p) begin
        ln.pieces[k] = q;
      end
    end
    foreach (ln.served[k]) begin
      if (ln.served[k] == q) begin
        ln.served[k] = p;
      end
    end

    // Place each line within the bounds of the read that now holds it
    v = version_within(ln, p.read_data, p.read_poison, read_floor(ln, p), read_ceiling(ln, p),
                       1'b1);
    p.read_version = v < 0 ? p.read_version : v;
    if (q.read_data_valid) begin
      v = version_within(ln, q.read_data, q.read_poison, read_floor(ln, q), read_ceiling(ln, q),
                         1'b1);
      q.read_version = v < 0 ? q.read_version : v;
    end
    log_read(ln, p);
    check_preds(p, "ReadOnce taken for another read");
  endfunction

  // Copy what the homes recorded about a piece's request and data
  local function void copy_request(rim_tb_piece to, rim_tb_piece from);
    to.bound = from.bound;
    to.tag = from.tag;
    to.requested = from.requested;
    to.requests = from.requests;
    to.request_cycle = from.request_cycle;
    to.done = from.done;
    to.retry_may_end = from.retry_may_end;
    to.ecc_poison = from.ecc_poison;
    to.ecc_unknown = from.ecc_unknown;
    to.read_data_valid = from.read_data_valid;
    to.read_data = from.read_data;
    to.read_poison = from.read_poison;
    to.read_version = from.read_version;
    to.data_cycle = from.data_cycle;
    to.data_flit_cycle = from.data_flit_cycle;

    // Move a failure of the link reset with the request it follows from
    to.failed = from.failed;
    to.reset_failed = from.reset_failed;
  endfunction

  // The piece's work on the mesh ended
  function void piece_finished(rim_tb_piece p);
    rim_tb_line ln;
    rim_tb_log::note($sformatf("reference: %s finished on the mesh", p.name()));
    p.done = 1'b1;
    ln = lines[p.line_addr];
    foreach (ln.pieces[k]) begin
      if (ln.pieces[k] == p) begin
        ln.pieces.delete(k);
        break;
      end
    end
  endfunction

  // A write or atomic that ended at its home without its data
  // The bridge ends such a piece, with an Evict, a failed grant or by leaving
  // its retry wait, only once the piece has failed, so its burst must answer
  // SLVERR. The line's versions hold bytes that its home never took, so those
  // bytes are no longer compared until a later write gives them again.
  function void fail_unperformed(rim_tb_piece p, string how);
    if (!p.is_write() || p.failed || p.data_seen) begin
      return;
    end
    rim_tb_log::note($sformatf("reference: %s failed without its data (%s)", p.name(), how));
    p.failed = 1'b1;
    mark_unknown(p, how);
    if (p.txn != null && !p.txn.answered) begin
      p.txn.must_fail = 1'b1;
    end
  endfunction

  // A read whose SLVERR beats came before it requested its line
  function void fail_unrequested_read(rim_tb_piece p);
    p.failed = 1'b1;
    piece_finished(p);
  endfunction

  // A burst answered with an allowed error
  function void fail_txn(rim_tb_axi_txn txn);
    rim_tb_log::note($sformatf("reference: %s failed", txn.name()));
    foreach (txn.pieces[k]) begin
      if (txn.pieces[k].visible && txn.is_write) begin
        continue;
      end
      txn.pieces[k].failed = 1'b1;

      // Keep a committed piece whose data is still on its way as unknown
      if (txn.is_write && !txn.pieces[k].data_seen) begin
        mark_unknown(txn.pieces[k], "SLVERR");
      end
      if (!txn.pieces[k].bound) begin
        piece_finished(txn.pieces[k]);
      end
    end
  endfunction

  // Forget every unfinished piece after a reset
  function void abandon_all();
    foreach (lines[a]) begin
      lines[a].read_log.delete();
      if (lines[a].pieces.size() != 0) begin
        foreach (lines[a].pieces[k]) begin
          if (!lines[a].pieces[k].data_seen) begin
            mark_unknown(lines[a].pieces[k], "abandoned");
          end
          lines[a].pieces[k].failed       = 1'b1;
          lines[a].pieces[k].reset_failed = 1'b1;
          lines[a].pieces[k].done         = 1'b1;
        end
        lines[a].pieces.delete();
      end
    end
    pending.delete();
    recent.delete();
  endfunction

  // Stop comparing the bytes that a hardware reset leaves without a known write
  // A piece that ended at its home without its data, such as a write that an
  // NDERR failed, has no SLVERR to tell the model so once the reset abandons
  // its burst, and its version would otherwise stay expected.
  function void abandon_unwritten();
    foreach (lines[a]) begin
      for (int v = 1; v <= lines[a].last_version(); v++) begin
        if (lines[a].ver_piece[v] != null && !lines[a].ver_piece[v].data_seen) begin
          mark_unknown(lines[a].ver_piece[v], "reset");
        end
      end
    end
  endfunction

  // Newest version whose DMA bytes match the data
  function int version_of(rim_tb_line ln, rim_pkg::line_data_t data);
    for (int v = ln.last_version(); v >= 0; v--) begin
      if (rim_tb_lanes_equal(data, ln.ver_data[v], ln.known_lanes(v))) begin
        return v;
      end
    end
    return -1;
  endfunction

  // Producer-consumer check on a CPU load
  // A CPU that has seen an ordered write of a stream must also see every
  // earlier write of that stream, on every line it loads afterwards.
  function void cpu_load(int unsigned cpu, rim_pkg::line_addr_t line_addr,
                         rim_pkg::line_data_t data);
    rim_tb_line ln;
    rim_tb_piece p;
    int v;
    if (!lines.exists(line_addr)) begin
      return;
    end
    ln = lines[line_addr];
    for (int c = 0; c < NumCpus; c++) begin
      if (ln.cpu_written[c]) begin
        rim_tb_log::check(
            data[8*(CpuLaneBase+2*c)+:16] == ln.cpu_value[c], "cpu", $sformatf(
            "CPU %0d load of %s lost the store of CPU %0d", cpu, rim_tb_line_name(line_addr), c));
      end
    end
    v = version_of(ln, data);
    if (v < 0) begin
      rim_tb_log::error(
          "cpu", $sformatf(
          "CPU %0d load of %s returned data of no write to it", cpu, rim_tb_line_name(line_addr)));
      return;
    end

    // Step back over writes that changed no DMA byte of the line
    // Such a write leaves the data as its predecessor did, so the load cannot
    // show that it is visible, and a load without it cannot show it missing.
    while (v > 0 && !ln.ver_piece[v].visible && rim_tb_lanes_equal(
        ln.ver_data[v], ln.ver_data[v-1], ln.lanes
    )) begin
      v--;
    end

    // Skip the order check while a failed write leaves bytes unknown
    // The load cannot then show which of the line's writes it saw.
    for (int k = v; k <= ln.last_version(); k++) begin
      if (ln.has_unknown(k)) begin
        return;
      end
    end
    pc_loads++;
    for (int k = v + 1; k <= ln.last_version(); k++) begin
      if (rim_tb_lanes_equal(ln.ver_data[k], ln.ver_data[k-1], ln.lanes)) begin
        continue;
      end
      p = ln.ver_piece[k];
      pc_checked++;
      if (p.seq <= cpu_seen[cpu][p.stream]) begin
        ordering_error($sformatf(
                       {
                         "producer-consumer: CPU %0d saw stream %0d up to seq %0d, ",
                         "then loaded %s without %s"
                       },
                       cpu,
                       p.stream,
                       cpu_seen[cpu][p.stream],
                       rim_tb_line_name(
                           line_addr
                       ),
                       p.name()
                       ));
        break;
      end
    end

    // Note every ordered write that the load showed, of any stream
    // A line's writes are performed in arrival order, so a load that returns
    // a version has seen every older version's write as well.
    for (int k = v; k > 0; k--) begin
      p = ln.ver_piece[k];
      if ((k == v || (p.data_seen && !p.failed)) && p.order_class == rim_pkg::ORDER_ORDERED &&
          p.seq > cpu_seen[cpu][p.stream]) begin
        cpu_seen[cpu][p.stream] = p.seq;
      end
    end
  endfunction

  // CPU store into its lanes of a shared line
  function void cpu_store(int unsigned cpu, rim_pkg::line_addr_t line_addr, bit [15:0] value);
    rim_tb_line ln;
    ln = get_line(line_addr);
    ln.cpu_value[cpu] = value;
    ln.cpu_written[cpu] = 1'b1;
  endfunction

  // A write's word lost its stored bits to an uncorrectable error
  // The word leaves the bridge poisoned with unknown data, so its lanes are no
  // longer compared and the poison of every later version is recomputed.
  // For an atomic the word is one of the original line that the ALU read.
  // The original value on R carries its poison, and the result words follow
  // the atomic's poison rules with the word poisoned.
  function void ecc_word_lost(rim_tb_piece p, int unsigned word);
    rim_tb_line ln;
    rim_pkg::line_poison_t original;
    ln = get_line(p.line_addr);
    p.ecc_poison[word] = 1'b1;
    p.ecc_unknown[word] = 1'b1;
    if (p.kind == rim_pkg::KIND_ATOMIC) begin
      original = ln.ver_poison[p.version-1] | p.ecc_poison;
      if (p.read_data_valid) begin
        original = original | p.read_poison;
      end
      ln.lanes = ln.lanes & ~rim_tb_word_lanes(p.txn.atomic_lost_words(p.ecc_unknown));
      ln.ver_poison[p.version] = next_poison(p, original);
    end else begin
      ln.lanes = ln.lanes & ~rim_tb_word_lanes(rim_pkg::line_poison_t'(1) << word);
      ln.ver_poison[p.version][word] = 1'b1;
    end
    for (int v = p.version + 1; v <= ln.last_version(); v++) begin
      ln.ver_poison[v] = next_poison(ln.ver_piece[v], ln.ver_poison[v-1]);
    end
  endfunction

  // An atomic's poison word lost its stored bits to an uncorrectable error
  // Every poison bit of the row reads as set and the data words stay
  // readable, so the ALU takes every original word as poisoned and the result
  // words follow the atomic's poison rules.
  function void ecc_atomic_poison_word_lost(rim_tb_piece p);
    rim_tb_line ln;
    ln = get_line(p.line_addr);
    p.ecc_poison = '1;
    ln.ver_poison[p.version] = next_poison(p, '1);
    for (int v = p.version + 1; v <= ln.last_version(); v++) begin
      ln.ver_poison[v] = next_poison(ln.ver_piece[v], ln.ver_poison[v-1]);
    end
  endfunction

  // A write's fill came with more poisoned words than its home held
  function void fill_poisoned(rim_tb_piece p, rim_pkg::line_poison_t extra);
    rim_tb_line ln;
    ln = get_line(p.line_addr);
    ln.ver_poison[p.version] = next_poison(p, ln.ver_poison[p.version-1] | extra);
    for (int v = p.version + 1; v <= ln.last_version(); v++) begin
      ln.ver_poison[v] = next_poison(ln.ver_piece[v], ln.ver_poison[v-1]);
    end

    // Keep the new poison unknown if the piece has already failed
    if (p.failed) begin
      mark_unknown(p, "poisoned fill");
    end
  endfunction

  // Bytes of a fill that reached the bridge changed
  // Bytes that the piece does not write keep the changed value in its
  // version and in later ones until a write gives them again, so they are
  // no longer compared.
  function void fill_bytes_changed(rim_tb_piece p, rim_pkg::line_mask_t bytes);
    rim_tb_line ln;
    if (p == null || !lines.exists(p.line_addr)) begin
      return;
    end
    ln = lines[p.line_addr];
    if (p.version < 1 || p.version > ln.last_version() || ln.ver_piece[p.version] != p) begin
      return;
    end
    for (int v = p.version; v <= ln.last_version(); v++) begin
      bytes = next_unknown(ln.ver_piece[v], bytes);
      if (bytes == '0) begin
        break;
      end
      ln.ver_unknown[v] = ln.ver_unknown[v] | bytes;
    end
  endfunction

  // Compare the homes' memory with the reference at the end
  function void final_check(rim_pkg::line_addr_t line_addr, rim_pkg::line_data_t data,
                            rim_pkg::line_poison_t poison);
    rim_tb_line ln;
    rim_pkg::line_mask_t differ;
    if (!lines.exists(line_addr)) begin
      return;
    end
    ln = lines[line_addr];
    foreach (ln.pieces[k]) begin
      rim_tb_log::error(
          "end", $sformatf(
          "%s never finished on the mesh (%s)", ln.pieces[k].name(), ln.pieces[k].state_name()));
    end
    for (int c = 0; c < NumCpus; c++) begin
      if (ln.cpu_written[c]) begin
        rim_tb_log::check(data[8*(CpuLaneBase+2*c)+:16] == ln.cpu_value[c], "end", $sformatf(
                          "%s lost the store of CPU %0d", rim_tb_line_name(line_addr), c));
      end
    end
    differ = '0;
    for (int b = 0; b < rim_pkg::LineBytes; b++) begin
      differ[b] = data[8*b+:8] != ln.ver_data[$][8*b+:8];
    end
    differ = differ & ln.known_lanes(ln.last_version());
    rim_tb_log::check(differ == '0, "end", $sformatf(
                      "%s at its home differs from the reference after %0d writes (bytes 0x%0h, unknown 0x%0h)",
                      rim_tb_line_name(
                          line_addr
                      ),
                      ln.last_version(),
                      differ,
                      ln.ver_unknown[$]
                      ));
    rim_tb_log::check(((poison ^ ln.ver_poison[$]) & ~ln.ver_poison_unknown[$]) == '0, "end",
                      $sformatf(
                      "%s poison 0x%0h at its home, expected 0x%0h on words 0x%0h",
                      rim_tb_line_name(
                          line_addr
                      ),
                      poison,
                      ln.ver_poison[$],
                      ~ln.ver_poison_unknown[$]
                      ));
  endfunction
endclass
