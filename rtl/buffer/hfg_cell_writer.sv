// Cell writer and tail records
module hfg_cell_writer
  import hfg_pkg::*;
#(
    parameter  int unsigned PORT        = 0,
    parameter  int unsigned FRAME_SLOTS = 8,
    parameter  int unsigned CELLS_W     = 7,
    localparam int unsigned SLOT_W      = $clog2(FRAME_SLOTS)
) (
    input  logic           clk,
    input  logic           rst_n,
    // rotation
    input  logic           rotation_writer_phase,
    input  bank_t          rotation_writer_next_bank,
    input  logic           rotation_writer_next_owned,
    // staging
    output staging_index_t writer_staging_chunk,
    output logic           writer_staging_chunk_done,
    input  logic           staging_writer_chunk_valid,
    input  seq_t           staging_writer_chunk_seq,
    input  logic           staging_writer_chunk_last,
    input  logic           staging_writer_chunk_ready,
    input  chunk_data_t    staging_writer_chunk_data,
    output seq_t           writer_staging_frame_seq,
    input  logic           staging_writer_frame_valid,
    input  logic           staging_writer_frame_cut_through,
    input  logic           staging_writer_frame_overflow,
    input  logic           staging_writer_frame_ended,
    output seq_t           writer_staging_emit_seq,
    output logic           writer_staging_emit,
    input  logic           staging_writer_emit_valid,
    input  logic           staging_writer_emit_cut_through,
    input  logic           staging_writer_emit_overflow,
    input  logic           staging_writer_emit_fcs_error,
    input  frame_len_t     staging_writer_emit_length,
    input  bt_t            staging_writer_emit_tail,
    // free list
    output logic           writer_free_request,
    output logic           writer_spare_valid,
    output logic           writer_free_miss,
    input  logic           free_writer_grant,
    input  cell_t          free_writer_cell,
    input  logic           free_writer_refuse,
    // link RAM
    output logic           writer_link_valid,
    output cell_t          writer_link_cell,
    output cell_t          writer_link_next,
    input  logic           link_writer_ready,
    // banks
    output logic           writer_bank_valid,
    output bank_t          writer_bank_bank,
    output cell_t          writer_bank_cell,
    output chunk_data_t    writer_bank_data,
    // tail records
    output logic           writer_mode_tail_valid,
    output tail_record_t   writer_mode_tail,
    input  logic           mode_writer_tail_ready,
    output logic           writer_stats_no_cell,
    output logic           writer_stats_overflow
);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [CELLS_W-1:0] cells_t;

  typedef struct packed {
    logic   done;
    logic   complete;
    logic   no_cell;
    cell_t  head_cell;
    bank_t  start_bank;
    cells_t cells;
  } result_t;

  // Frame under the writer
  staging_index_t chunk_q;
  seq_t frame_seq_q;
  chunk_index_t index_q;
  logic stopped_q;
  logic no_cell_q;
  bank_t start_bank_q;
  cell_t head_cell_q;
  cell_t cell_q;
  cells_t cells_q;
  logic spare_valid_q;
  cell_t spare_q;
  logic link_valid_q;
  cell_t link_cell_q;
  cell_t link_next_q;

  assign writer_staging_chunk = chunk_q;
  assign writer_staging_frame_seq = frame_seq_q;

  // Decide what to do with the chunk under the pointer
  logic  here;
  logic  stop;
  logic  overflow_end;
  logic  skip;
  logic  first_chunk;
  logic  new_cell;
  bank_t target_bank;
  logic  bank_match;
  logic  truncate;
  logic  attempt;
  logic  cell_ready;
  logic  write;
  logic  miss;
  logic  finish;
  logic  complete;

  assign here = staging_writer_chunk_valid && staging_writer_chunk_seq == frame_seq_q;
  assign stop = staging_writer_frame_cut_through || staging_writer_frame_overflow || stopped_q;
  // Close an overflowed frame only at its end, as a runt that overflowed leaves no frame behind
  assign overflow_end = staging_writer_frame_valid && staging_writer_frame_overflow &&
      staging_writer_frame_ended && !here;
  assign skip = here && staging_writer_chunk_ready && stop;
  assign first_chunk = index_q == '0;
  assign new_cell = index_q[BANK_W-1:0] == '0;
  assign target_bank = first_chunk ? rotation_writer_next_bank :
      start_bank_q + bank_t'(index_q[BANK_W-1:0]);
  assign bank_match = rotation_writer_next_owned && rotation_writer_next_bank == target_bank;
  assign truncate = here && staging_writer_chunk_ready && !stop &&
      index_q == chunk_index_t'(MAX_FRAME_CHUNKS);
  assign attempt = here && staging_writer_chunk_ready && !stop && !truncate &&
      rotation_writer_phase && bank_match;
  assign cell_ready = !new_cell || (spare_valid_q && (first_chunk || !link_valid_q));
  assign write = attempt && cell_ready;
  assign miss = attempt && new_cell && !spare_valid_q && !free_writer_grant;
  assign complete = write && staging_writer_chunk_last;
  assign finish = ((skip || write) && staging_writer_chunk_last) || overflow_end;
  assign writer_staging_chunk_done = skip || write;

  // Advance through the frame
  cells_t cells_next;
  cell_t  head_next;

  assign cells_next = cells_q + cells_t'(write && new_cell);
  assign head_next  = (write && first_chunk) ? spare_q : head_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_q <= '0;
      frame_seq_q <= '0;
      index_q <= '0;
      stopped_q <= 1'b0;
      no_cell_q <= 1'b0;
      cells_q <= '0;
    end else begin
      if (skip || write) begin
        chunk_q <= chunk_q + 1'b1;
      end
      if (finish) begin
        frame_seq_q <= frame_seq_q + 1'b1;
        index_q <= '0;
        stopped_q <= 1'b0;
        no_cell_q <= 1'b0;
        cells_q <= '0;
      end else begin
        if (write) begin
          index_q <= index_q + 1'b1;
        end
        if (free_writer_refuse || truncate) begin
          stopped_q <= 1'b1;
        end
        if (free_writer_refuse) begin
          no_cell_q <= 1'b1;
        end
        cells_q <= cells_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      cell_q <= new_cell ? spare_q : cell_q;
      head_cell_q <= head_next;
      if (first_chunk) begin
        start_bank_q <= rotation_writer_next_bank;
      end
    end
  end

  // Keep one spare cell allocated ahead of need
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
    end else if (free_writer_grant) begin
      spare_valid_q <= 1'b1;
    end else if (write && new_cell) begin
      spare_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (free_writer_grant) begin
      spare_q <= free_writer_cell;
    end
  end

  assign writer_free_request = !spare_valid_q;
  assign writer_spare_valid  = spare_valid_q;

  // Report a missed slot to the free list, which promises a cell or refuses in the next cycle
  logic miss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= 1'b0;
    end else begin
      miss_q <= miss;
    end
  end

  assign writer_free_miss = miss_q;

  // Link the previous cell to the new one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
    end else if (write && new_cell && !first_chunk) begin
      link_valid_q <= 1'b1;
    end else if (link_writer_ready) begin
      link_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write && new_cell && !first_chunk) begin
      link_cell_q <= cell_q;
      link_next_q <= spare_q;
    end
  end

  assign writer_link_valid = link_valid_q;
  assign writer_link_cell  = link_cell_q;
  assign writer_link_next  = link_next_q;

  // Present the chunk to the bank in the write cycle of the next step
  logic bank_valid_q;
  bank_t bank_bank_q;
  cell_t bank_cell_q;
  chunk_data_t bank_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_q <= 1'b0;
    end else begin
      bank_valid_q <= write;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      bank_bank_q <= target_bank;
      bank_cell_q <= new_cell ? spare_q : cell_q;
      bank_data_q <= staging_writer_chunk_data;
    end
  end

  assign writer_bank_valid = bank_valid_q;
  assign writer_bank_bank  = bank_bank_q;
  assign writer_bank_cell  = bank_cell_q;
  assign writer_bank_data  = bank_data_q;

  // Results of finished frames, waiting for their decision and tail
  result_t [FRAME_SLOTS-1:0] result_q;
  seq_t emit_seq_q;
  slot_t frame_slot;
  slot_t emit_slot;
  result_t emit_result;

  assign frame_slot  = frame_seq_q[SLOT_W-1:0];
  assign emit_slot   = emit_seq_q[SLOT_W-1:0];
  assign emit_result = result_q[emit_slot];

  logic tail_valid_q;
  tail_record_t tail_q;
  logic stored;
  logic emit;

  assign stored = emit_result.complete && !staging_writer_emit_cut_through &&
      !staging_writer_emit_overflow;
  assign emit = staging_writer_emit_valid && emit_result.done && !link_valid_q &&
      (!tail_valid_q || mode_writer_tail_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q   <= '0;
      emit_seq_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < FRAME_SLOTS; slot++) begin
        if (emit && 32'(emit_slot) == slot) begin
          result_q[slot].done <= 1'b0;
        end
        if (finish && 32'(frame_slot) == slot) begin
          result_q[slot].done <= 1'b1;
          result_q[slot].complete <= complete && !stopped_q && !no_cell_q;
          result_q[slot].no_cell <= no_cell_q || free_writer_refuse;
          result_q[slot].head_cell <= head_next;
          result_q[slot].start_bank <= (write && first_chunk) ? rotation_writer_next_bank :
              start_bank_q;
          result_q[slot].cells <= cells_next;
        end
      end
      if (emit) begin
        emit_seq_q <= emit_seq_q + 1'b1;
      end
    end
  end

  assign writer_staging_emit_seq = emit_seq_q;
  assign writer_staging_emit = emit;

  // Tail record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid_q <= 1'b0;
    end else if (emit) begin
      tail_valid_q <= 1'b1;
    end else if (mode_writer_tail_ready) begin
      tail_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      tail_q.ingress <= port_t'(PORT);
      tail_q.seq <= emit_seq_q;
      tail_q.length <= staging_writer_emit_length;
      tail_q.fcs_error <= staging_writer_emit_fcs_error;
      tail_q.no_cell <= emit_result.no_cell;
      tail_q.overflow <= staging_writer_emit_overflow;
      tail_q.stored <= stored;
      tail_q.head_cell <= emit_result.head_cell;
      tail_q.loose_cells <= stored ? '0 : frame_cells_t'(emit_result.cells);
      tail_q.start_bank <= emit_result.start_bank;
      tail_q.tail <= staging_writer_emit_tail;
    end
  end

  assign writer_mode_tail_valid = tail_valid_q;
  assign writer_mode_tail = tail_q;

  // Count drops once, at the record
  logic no_cell_event_q;
  logic overflow_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_cell_event_q  <= 1'b0;
      overflow_event_q <= 1'b0;
    end else begin
      no_cell_event_q  <= emit && emit_result.no_cell && !staging_writer_emit_cut_through;
      overflow_event_q <= emit && staging_writer_emit_overflow;
    end
  end

  assign writer_stats_no_cell  = no_cell_event_q;
  assign writer_stats_overflow = overflow_event_q;

endmodule
