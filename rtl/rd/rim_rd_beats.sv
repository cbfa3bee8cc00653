// Read return beat path

module rim_rd_beats
  import rim_pkg::*;
  import rim_rd_pkg::*;
#(
    parameter bit UseMacros = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Picked visits
    input  logic         pick_valid_in,
    input  visit_kind_e  pick_kind_in,
    input  visit_t       pick_visit_in,
    input  rd_burst_id_t pick_rec_in,
    output logic         pick_ready_out,

    // Record fields of a record visit
    output rd_burst_id_t visit_rec_out,
    input  rd_shape_t    visit_shape_in,
    input  logic         visit_error_in,
    input  logic         visit_failed_in,

    // Line buffer reads
    output lbuf_read_t rd_lbuf_read,
    input  logic       lbuf_rd_read_ready,
    input  logic       lbuf_rd_data_valid,
    input  trk_idx_t   lbuf_rd_data_idx,
    input  line_word_t lbuf_rd_data,

    // Atomic return values
    input logic                              atom_write_valid_in,
    input rd_burst_id_t                      atom_write_rec_in,
    input logic         [AtomValueWidth-1:0] atom_write_value_in,

    // Fabric-data bypass
    input  logic      link_rx_dat_valid,
    input  dat_line_t link_rx_dat_line,
    output logic      bypass_open_out,
    input  logic      bypass_fire_in,
    input  visit_t    bypass_visit_in,

    // Pieces whose last beat went to R
    output trk_ref_t rd_trk_done,

    // R channel
    output logic                         s_axi_rvalid,
    input  logic                         s_axi_rready,
    output axi_id_t                      s_axi_rid,
    output beat_data_t                   s_axi_rdata,
    output logic         [RespWidth-1:0] s_axi_rresp,
    output logic                         s_axi_rlast,
    output beat_poison_t                 s_axi_ruser
);

  // Bank of a record in the atomic value store
  function automatic atom_bank_t bank_of(rd_burst_id_t rec);
    return atom_bank_t'({1'b0, rec} >> AtomAddressWidth);
  endfunction

  // Read stage

  logic         read_valid_q;
  visit_kind_e  read_kind_q;
  visit_t       read_visit_q;
  rd_burst_id_t read_rec_q;
  logic         read_needed;
  logic         read_advance;
  visit_t       read_visit;
  logic         read_atomic;

  logic         fetch_valid_q;
  logic         land_valid_q;
  logic         fifo_valid;
  inflight_t    inflight;
  inflight_t    fifo_count;

  // Read the row of a piece with data
  assign read_needed = read_valid_q && (read_kind_q == VISIT_PIECE) && !read_visit_q.slverr;
  assign read_advance = read_valid_q && (!read_needed || lbuf_rd_read_ready);
  assign rd_lbuf_read.valid = read_needed;
  assign rd_lbuf_read.idx = read_visit_q.idx;

  // Count visits between the pick and the generator
  // The queue never fills, because a visit is picked only when every visit
  // already on its way has a queue entry.
  assign inflight = inflight_t'(read_valid_q) + inflight_t'(fetch_valid_q) +
      inflight_t'(land_valid_q) + fifo_count;
  assign pick_ready_out = (!read_valid_q || read_advance) && (inflight < inflight_t'(VisitDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (pick_valid_in) begin
      read_valid_q <= 1'b1;
    end else if (read_advance) begin
      read_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid_in) begin
      read_kind_q  <= pick_kind_in;
      read_visit_q <= pick_visit_in;
      read_rec_q   <= pick_rec_in;
    end
  end

  // Describe record visits from their record
  // An error record answers every beat of its burst with SLVERR, and an
  // atomic returns one beat at its own address and size. Neither holds a
  // read tracker.
  assign visit_rec_out = read_rec_q;

  assign read_atomic   = (read_kind_q == VISIT_RECORD) && !visit_error_in;

  always_comb begin
    read_visit = read_visit_q;
    if (read_kind_q == VISIT_RECORD) begin
      read_visit.desc.id = visit_shape_in.id;
      read_visit.desc.size = visit_shape_in.size;
      read_visit.desc.wrap_mask = '0;
      read_visit.desc.burst_last = 1'b1;
      read_visit.poison_all = 1'b0;
      read_visit.done = 1'b0;
      if (visit_error_in) begin
        read_visit.desc.offset = '0;
        read_visit.desc.beats = beat_count_t'(visit_shape_in.len) + 1'b1;
        read_visit.desc.mode = VISIT_FIXED;
        read_visit.slverr = 1'b1;
      end else begin
        read_visit.desc.offset = visit_shape_in.offset;
        read_visit.desc.beats = beat_count_t'(1);
        read_visit.desc.mode = VISIT_INCR;
        read_visit.slverr = visit_failed_in;
      end
    end
  end

  // Atomic value store

  logic                                                atom_read;
  logic       [  NumAtomBanks-1:0][AtomValueWidth-1:0] atom_bank_data;
  logic       [AtomValueWidth-1:0]                     atom_value;
  atom_bank_t                                          atom_bank_q;

  assign atom_read = read_advance && read_atomic;

  for (genvar bank = 0; bank < NumAtomBanks; bank++) begin : gen_atom_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = atom_write_valid_in && (bank_of(atom_write_rec_in) == atom_bank_t'(bank));
    assign bank_read  = atom_read && (bank_of(read_rec_q) == atom_bank_t'(bank));

    rim_ram_1r1w #(
        .Width    (AtomValueWidth),
        .Depth    (AtomBankDepth),
        .UseMacros(UseMacros)
    ) u_atom_ram (
        .clk          (clk),
        .wr_enable_in (bank_write),
        .wr_address_in(atom_write_rec_in[AtomAddressWidth-1:0]),
        .wr_data_in   (atom_write_value_in),
        .wr_mask_in   ('1),
        .rd_enable_in (bank_read),
        .rd_address_in(read_rec_q[AtomAddressWidth-1:0]),
        .rd_data_out  (atom_bank_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (atom_read) begin
      atom_bank_q <= bank_of(read_rec_q);
    end
  end

  assign atom_value = atom_bank_data[atom_bank_q];

  // Fetch and landing stages

  visit_t                            fetch_visit_q;
  logic                              fetch_row_q;
  logic                              fetch_atomic_q;
  visit_t                            land_visit_q;
  logic                              land_row_q;
  logic                              land_atomic_q;
  logic         [AtomValueWidth-1:0] land_value_q;
  visit_entry_t                      land_entry;

  // Wait the two cycles of the line buffer read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      land_valid_q  <= 1'b0;
    end else begin
      fetch_valid_q <= read_advance;
      land_valid_q  <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_advance) begin
      fetch_visit_q  <= read_visit;
      fetch_row_q    <= read_needed;
      fetch_atomic_q <= read_atomic;
    end
    if (fetch_valid_q) begin
      land_visit_q  <= fetch_visit_q;
      land_row_q    <= fetch_row_q;
      land_atomic_q <= fetch_atomic_q;
      land_value_q  <= atom_value;
    end
  end

  // Attach the line
  // An atomic value is repeated in every chunk of the line, and the beat's
  // byte lanes pick the addressed copy.
  always_comb begin
    land_entry.visit = land_visit_q;
    land_entry.line  = '0;
    if (land_row_q) begin
      land_entry.line = lbuf_rd_data;
    end else if (land_atomic_q && !land_visit_q.slverr) begin
      for (int unsigned chunk = 0; chunk < AtomChunks; chunk++) begin
        land_entry.line.data[AtomChunkWidth*chunk+:AtomChunkWidth] =
            land_value_q[AtomChunkWidth-1:0];
        land_entry.line.poison[AtomChunkWords*chunk+:AtomChunkWords] =
            land_value_q[AtomValueWidth-1:AtomChunkWidth];
      end
    end
  end

  // Visit queue

  visit_entry_t fifo_head;
  logic         fifo_pop;
  logic         fifo_push_ready;

  rim_fifo #(
      .T    (visit_entry_t),
      .Depth(VisitDepth)
  ) u_visit_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_in      (1'b0),
      .push_valid_in (land_valid_q),
      .push_ready_out(fifo_push_ready),
      .push_data_in  (land_entry),
      .pop_valid_out (fifo_valid),
      .pop_ready_in  (fifo_pop),
      .pop_data_out  (fifo_head),
      .count_out     (fifo_count)
  );

  // Beat generator

  logic       gen_valid_q;
  visit_t     gen_visit_q;
  line_word_t gen_line_q;
  line_word_t bypass_line_q;

  logic       r_valid_q;
  logic       load_ok;
  logic       source_valid;
  visit_t     source_visit;
  line_word_t source_line;
  logic       emit;
  logic       source_last;
  r_beat_t    beat;

  // Keep the arriving fabric line for the bypass a cycle later
  always_ff @(posedge clk) begin
    if (link_rx_dat_valid) begin
      bypass_line_q <= '{poison: link_rx_dat_line.poison, data: link_rx_dat_line.data};
    end
  end

  // The bypass needs an empty path and an empty R register, which keeps it
  // off the RREADY input.
  assign bypass_open_out = !read_valid_q && !fetch_valid_q && !land_valid_q && !fifo_valid &&
      !gen_valid_q && !r_valid_q;

  // Choose the visit that sends the next beat
  always_comb begin
    if (bypass_fire_in) begin
      source_valid = 1'b1;
      source_visit = bypass_visit_in;
      source_line  = bypass_line_q;
    end else if (gen_valid_q) begin
      source_valid = 1'b1;
      source_visit = gen_visit_q;
      source_line  = gen_line_q;
    end else begin
      source_valid = fifo_valid;
      source_visit = fifo_head.visit;
      source_line  = fifo_head.line;
    end
  end

  assign load_ok = !r_valid_q || s_axi_rready;
  assign emit = source_valid && load_ok;
  assign source_last = (source_visit.desc.beats == beat_count_t'(1));
  assign beat = form_beat(
      source_visit.desc.id,
      source_visit.desc.offset,
      source_visit.desc.burst_last && source_last,
      source_visit.desc.size,
      source_line,
      source_visit.slverr,
      source_visit.poison_all
  );

  // Take the queue head when the generator starts on it or refills
  assign fifo_pop = fifo_valid && !bypass_fire_in &&
      (gen_valid_q ? (emit && source_last) : (emit || !load_ok));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid_q <= 1'b0;
    end else if (bypass_fire_in || gen_valid_q || fifo_pop) begin
      if (!gen_valid_q && !bypass_fire_in && !emit) begin
        gen_valid_q <= 1'b1;
      end else if (emit && !source_last) begin
        gen_valid_q <= 1'b1;
      end else if (emit && source_last) begin
        gen_valid_q <= gen_valid_q && fifo_pop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit && !source_last) begin
      gen_visit_q.desc <= next_beat(source_visit.desc);
      gen_visit_q.slverr <= source_visit.slverr;
      gen_visit_q.poison_all <= source_visit.poison_all;
      gen_visit_q.done <= source_visit.done;
      gen_visit_q.idx <= source_visit.idx;
      gen_line_q <= source_line;
    end else if (fifo_pop) begin
      gen_visit_q <= fifo_head.visit;
      gen_line_q  <= fifo_head.line;
    end
  end

  // R register

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (emit) begin
      r_valid_q <= 1'b1;
    end else if (s_axi_rready) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      s_axi_rid   <= beat.id;
      s_axi_rdata <= beat.data;
      s_axi_rresp <= beat.slverr ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      s_axi_rlast <= beat.last;
      s_axi_ruser <= beat.user;
    end
  end

  assign s_axi_rvalid = r_valid_q;

  // Release the tracker after its last beat
  logic trk_release;

  assign trk_release = emit && source_last && source_visit.done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_trk_done <= '0;
    end else begin
      rd_trk_done.valid <= trk_release;
      if (trk_release) begin
        rd_trk_done.idx <= source_visit.idx;
      end
    end
  end

  // The landing stage knows which reads return data, which the checker ties to
  // the returned index.
  logic unused_returns;

  assign unused_returns = ^{lbuf_rd_data_valid, lbuf_rd_data_idx, fifo_push_ready,
                            visit_shape_in.burst, visit_shape_in.pieces,
                            link_rx_dat_line.header, link_rx_dat_line.byte_mask};

endmodule
