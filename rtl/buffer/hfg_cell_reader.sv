// Cell reader
module hfg_cell_reader
  import hfg_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        launch_reader_valid,
    input  read_req_t   launch_reader_req,
    output logic        reader_launch_ready,
    output logic        reader_launch_chunk_valid,
    output read_chunk_t reader_launch_chunk,
    input  logic        launch_reader_chunk_ready,
    // The step number is not needed because the bank input already carries it.
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t       rotation_reader_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        rotation_reader_phase,
    input  bank_t       rotation_reader_bank,
    input  logic        rotation_reader_owned,
    output logic        reader_bank_valid,
    output cell_t       reader_bank_cell,
    input  logic        bank_reader_valid,
    input  chunk_data_t bank_reader_data,
    output logic        reader_link_valid,
    output cell_t       reader_link_cell,
    input  logic        link_reader_ready,
    input  logic        link_reader_valid,
    input  cell_t       link_reader_next,
    output logic        reader_free_valid,
    output cell_t       reader_free_cell,
    input  logic        free_reader_ready
);

  // Sizes
  localparam int unsigned REQUEST_DEPTH = 2;
  localparam int unsigned RECORD_DEPTH = 2;
  localparam int unsigned INFLIGHT_DEPTH = 4;
  localparam int unsigned RELEASE_DEPTH = 2;
  localparam int unsigned WINDOW_DEPTH = 2;
  localparam int unsigned REORDER_SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(REORDER_SLOTS);
  localparam int unsigned CHUNK_SHIFT = $clog2(CHUNK_BYTES);
  localparam int unsigned CELL_SHIFT = $clog2(CHUNKS_PER_CELL);
  localparam int unsigned FRAME_CHUNK_W = FRAME_LEN_W - CHUNK_SHIFT;
  localparam int unsigned CELL_INDEX_W = FRAME_CHUNK_W - CELL_SHIFT;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [WINDOW_DEPTH-1:0] window_mask_t;
  typedef logic [SLOT_W:0] slot_pointer_t;
  typedef logic [CELL_SHIFT-1:0] cell_chunk_t;
  typedef logic [FRAME_CHUNK_W-1:0] frame_chunk_t;
  typedef logic [CELL_INDEX_W-1:0] cell_index_t;

  // One cell of a frame list, in frame order
  typedef struct packed {
    cell_t       number;
    bank_t       start_bank;
    cell_chunk_t last_chunk;
    logic        frame_end;
  } cell_record_t;

  // Window entry
  typedef struct packed {
    cell_t number;
    slot_t slot;
  } window_entry_t;

  // Reorder slot tag, written when the slot is reserved
  typedef struct packed {
    logic  last;
    logic  release_cell;
    cell_t number;
  } slot_tag_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_CELL,
    WALK_LINK_REQUEST,
    WALK_LINK_WAIT
  } walk_state_e;

  // Per-bank and per-slot arrays
  typedef logic [NUM_BANKS-1:0] bank_flags_t;
  typedef window_mask_t [NUM_BANKS-1:0] window_masks_t;
  typedef window_entry_t [WINDOW_DEPTH-1:0] bank_queue_t;
  typedef bank_queue_t [NUM_BANKS-1:0] window_entries_t;
  typedef logic [REORDER_SLOTS-1:0] slot_flags_t;
  typedef slot_tag_t [REORDER_SLOTS-1:0] slot_tags_t;
  typedef chunk_data_t [REORDER_SLOTS-1:0] slot_chunks_t;

  // Request queue
  logic accept_q;
  logic request_push_valid;
  logic request_push_ready;
  logic request_out_valid;
  read_req_t request_out_data;
  logic request_out_ready;

  // Link walker
  walk_state_e walk_state_q;
  walk_state_e walk_state_d;
  cell_t walk_cell_q;
  bank_t walk_bank_q;
  cell_index_t walk_cells_left_q;
  cell_chunk_t walk_tail_chunk_q;
  logic walk_load;
  logic walk_push;
  logic walk_last_cell;
  frame_chunk_t request_last_chunk;
  cell_record_t walk_record;

  // Cell record queue
  logic record_in_ready;
  logic record_out_valid;
  cell_record_t record_out_data;
  logic record_out_ready;

  // Window fill
  logic fill_valid_q;
  cell_record_t fill_record_q;
  cell_chunk_t fill_chunk_q;
  bank_t fill_bank;
  logic fill_insert;
  logic fill_cell_done;
  logic fill_next;
  slot_t fill_slot;
  slot_tag_t fill_tag;
  window_entry_t fill_entry;

  // Reorder slot pointers
  slot_pointer_t insert_pointer_q;
  slot_pointer_t deliver_pointer_q;
  slot_pointer_t slots_reserved;
  logic slot_available;

  // Prefetch window, a short queue per bank
  window_masks_t window_valid_q;
  window_masks_t window_valid_d;
  window_masks_t window_kept;
  window_masks_t window_place;
  bank_flags_t window_push;
  bank_flags_t window_pop;
  window_entries_t window_entry_q;

  // Bank read issue
  logic issue;
  window_entry_t issue_entry;
  slot_t issue_slot;
  logic bank_valid_q;
  cell_t bank_cell_q;
  logic inflight_in_ready;
  logic inflight_out_valid;
  slot_t return_slot;
  logic read_return;

  // Reorder slots
  slot_flags_t slot_full_q;
  slot_tags_t slot_tag_q;
  slot_chunks_t slot_data_q;

  // Delivery
  slot_t deliver_slot;
  slot_tag_t deliver_tag;
  logic chunk_out_free;
  logic chunk_load;
  logic deliver;
  logic release_in_valid;
  logic release_in_ready;
  logic chunk_valid_q;
  logic chunk_last_q;
  chunk_data_t chunk_data_q;

  // Accept requests once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept_q <= 1'b0;
    else if (!accept_q) accept_q <= 1'b1;
  end

  assign request_push_valid  = launch_reader_valid && accept_q;
  assign reader_launch_ready = request_push_ready && accept_q;

  // Queue read requests
  // The queues' count and flags repeat their handshakes, so they are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  hfg_fifo #(
      .WIDTH($bits(read_req_t)),
      .DEPTH(REQUEST_DEPTH)
  ) request_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(request_push_valid),
      .push_data (launch_reader_req),
      .push_ready(request_push_ready),
      .pop_valid (request_out_valid),
      .pop_data  (request_out_data),
      .pop_ready (request_out_ready),
      .count     (),
      .full      (),
      .empty     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Split the frame into cells
  assign request_last_chunk = (request_out_data.length == '0) ? '0 :
      frame_chunk_t'((request_out_data.length - 1'b1) >> CHUNK_SHIFT);

  // Walk the frame list
  assign walk_last_cell = walk_cells_left_q == '0;

  always_comb begin
    walk_state_d = walk_state_q;
    walk_load = 1'b0;
    walk_push = 1'b0;
    case (walk_state_q)
      WALK_IDLE: begin
        walk_load = request_out_valid;
      end
      WALK_CELL: begin
        if (record_in_ready) begin
          if (walk_last_cell) begin
            walk_push = 1'b1;
            walk_load = request_out_valid;
            walk_state_d = WALK_IDLE;
          end else begin
            walk_state_d = WALK_LINK_REQUEST;
          end
        end
      end
      WALK_LINK_REQUEST: begin
        if (link_reader_ready) begin
          walk_push = 1'b1;
          walk_state_d = WALK_LINK_WAIT;
        end
      end
      WALK_LINK_WAIT: begin
        if (link_reader_valid) begin
          walk_state_d = (walk_cells_left_q != cell_index_t'(1) && record_in_ready) ?
              WALK_LINK_REQUEST : WALK_CELL;
        end
      end
      // Only an unknown state lands here, as before the first reset. The checker flags an
      // unknown state once out of reset.
      default: walk_state_d = WALK_IDLE;
    endcase
    if (walk_load) walk_state_d = WALK_CELL;
  end

  assign request_out_ready = walk_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_IDLE;
      walk_cell_q <= '0;
      walk_bank_q <= '0;
      walk_cells_left_q <= '0;
      walk_tail_chunk_q <= '0;
    end else begin
      if (walk_state_d != walk_state_q) walk_state_q <= walk_state_d;
      if (walk_load) begin
        walk_cell_q <= request_out_data.head_cell;
        walk_bank_q <= request_out_data.start_bank;
        walk_cells_left_q <= request_last_chunk[FRAME_CHUNK_W-1:CELL_SHIFT];
        walk_tail_chunk_q <= request_last_chunk[CELL_SHIFT-1:0];
      end else if (walk_state_q == WALK_LINK_WAIT && link_reader_valid) begin
        walk_cell_q <= link_reader_next;
        walk_cells_left_q <= walk_cells_left_q - 1'b1;
      end
    end
  end

  // Request the next link
  // A cell is queued for reading only once its own link read has been accepted, so the cell
  // cannot be released and reused while its link entry is still to be read.
  assign reader_link_valid = walk_state_q == WALK_LINK_REQUEST;
  assign reader_link_cell = walk_cell_q;

  // Queue cell records
  assign walk_record = '{
          number: walk_cell_q,
          start_bank: walk_bank_q,
          last_chunk: walk_last_cell ? walk_tail_chunk_q : cell_chunk_t'(CHUNKS_PER_CELL - 1),
          frame_end: walk_last_cell
      };

  /* verilator lint_off PINCONNECTEMPTY */
  hfg_fifo #(
      .WIDTH($bits(cell_record_t)),
      .DEPTH(RECORD_DEPTH)
  ) record_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(walk_push),
      .push_data (walk_record),
      .push_ready(record_in_ready),
      .pop_valid (record_out_valid),
      .pop_data  (record_out_data),
      .pop_ready (record_out_ready),
      .count     (),
      .full      (),
      .empty     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Reserve reorder slots in frame order
  assign slots_reserved = insert_pointer_q - deliver_pointer_q;
  assign slot_available = slots_reserved != slot_pointer_t'(REORDER_SLOTS);

  // Insert chunks into the window
  assign fill_bank = fill_record_q.start_bank + bank_t'(fill_chunk_q);
  assign fill_insert = fill_valid_q && !window_valid_q[fill_bank][WINDOW_DEPTH-1] && slot_available;
  assign fill_cell_done = fill_insert && (fill_chunk_q == fill_record_q.last_chunk);
  assign fill_next = !fill_valid_q || fill_cell_done;
  assign record_out_ready = fill_next;
  assign fill_slot = insert_pointer_q[SLOT_W-1:0];
  assign fill_tag = '{
          last: fill_record_q.frame_end && (fill_chunk_q == fill_record_q.last_chunk),
          release_cell: fill_chunk_q == fill_record_q.last_chunk,
          number: fill_record_q.number
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fill_record_q <= '0;
      fill_chunk_q <= '0;
      insert_pointer_q <= '0;
    end else begin
      if (fill_next) fill_valid_q <= record_out_valid;
      if (fill_next && record_out_valid) begin
        fill_record_q <= record_out_data;
        fill_chunk_q  <= '0;
      end else if (fill_insert) begin
        fill_chunk_q <= fill_chunk_q + 1'b1;
      end
      if (fill_insert) insert_pointer_q <= insert_pointer_q + 1'b1;
    end
  end

  // Pick the chunk in the owned bank
  // The decision is taken in the write-phase cycle of a step and registered, so the request is
  // presented in the read-phase cycle of the same step.
  assign issue_entry = window_entry_q[rotation_reader_bank][0];
  assign issue_slot = issue_entry.slot;
  assign issue = !rotation_reader_phase && rotation_reader_owned &&
      window_valid_q[rotation_reader_bank][0] && inflight_in_ready;

  // Update the bank queues
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      window_push[bank] = fill_insert && fill_bank == bank_t'(bank);
      window_pop[bank] = issue && rotation_reader_bank == bank_t'(bank);
      window_kept[bank] = window_pop[bank] ? window_valid_q[bank] >> 1 : window_valid_q[bank];
      window_place[bank] = ~window_kept[bank] & ((window_kept[bank] << 1) | window_mask_t'(1));
      window_valid_d[bank] = window_kept[bank] | (window_push[bank] ? window_place[bank] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_valid_q <= '0;
    else if (fill_insert || issue) window_valid_q <= window_valid_d;
  end

  assign fill_entry = '{number: fill_record_q.number, slot: fill_slot};

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_window_bank
    for (genvar depth = 0; depth < WINDOW_DEPTH; depth++) begin : g_window_entry
      if (depth < WINDOW_DEPTH - 1) begin : g_shift
        always_ff @(posedge clk) begin
          if (window_push[bank] && window_place[bank][depth])
            window_entry_q[bank][depth] <= fill_entry;
          else if (window_pop[bank]) window_entry_q[bank][depth] <= window_entry_q[bank][depth+1];
        end
      end else begin : g_tail
        always_ff @(posedge clk) begin
          if (window_push[bank] && window_place[bank][depth])
            window_entry_q[bank][depth] <= fill_entry;
        end
      end
    end
  end

  // Present the bank request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_q <= 1'b0;
      bank_cell_q  <= '0;
    end else begin
      if (issue || bank_valid_q) bank_valid_q <= issue;
      if (issue) bank_cell_q <= issue_entry.number;
    end
  end

  assign reader_bank_valid = bank_valid_q;
  assign reader_bank_cell  = bank_cell_q;

  // Track reads in flight
  /* verilator lint_off PINCONNECTEMPTY */
  hfg_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(INFLIGHT_DEPTH)
  ) inflight_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_data (issue_slot),
      .push_ready(inflight_in_ready),
      .pop_valid (inflight_out_valid),
      .pop_data  (return_slot),
      .pop_ready (bank_reader_valid),
      .count     (),
      .full      (),
      .empty     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign read_return = bank_reader_valid && inflight_out_valid;

  // Deliver in frame order
  assign deliver_slot = deliver_pointer_q[SLOT_W-1:0];
  assign deliver_tag = slot_tag_q[deliver_slot];
  assign chunk_out_free = !chunk_valid_q || launch_reader_chunk_ready;
  assign deliver = slot_full_q[deliver_slot] && chunk_out_free &&
      (!deliver_tag.release_cell || release_in_ready);
  assign release_in_valid = deliver && deliver_tag.release_cell;

  // Fill and drain slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q <= '0;
      deliver_pointer_q <= '0;
    end else begin
      for (int index = 0; index < REORDER_SLOTS; index++) begin
        if (read_return && return_slot == slot_t'(index)) slot_full_q[index] <= 1'b1;
        else if (deliver && deliver_slot == slot_t'(index)) slot_full_q[index] <= 1'b0;
      end
      if (deliver) deliver_pointer_q <= deliver_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_insert) slot_tag_q[fill_slot] <= fill_tag;
    if (read_return) slot_data_q[return_slot] <= bank_reader_data;
  end

  // Hold the outgoing chunk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid_q <= 1'b0;
      chunk_last_q  <= 1'b0;
    end else begin
      if (deliver || launch_reader_chunk_ready) chunk_valid_q <= deliver;
      if (deliver) chunk_last_q <= deliver_tag.last;
    end
  end

  // The data register loads on a full head slot without waiting for the release check, to keep
  // the slot decode and the free-list handshake off its enable. Only the valid flag follows it.
  assign chunk_load = chunk_out_free && slot_full_q[deliver_slot];

  always_ff @(posedge clk) begin
    if (chunk_load) chunk_data_q <= slot_data_q[deliver_slot];
  end

  assign reader_launch_chunk_valid = chunk_valid_q;
  assign reader_launch_chunk = '{data: chunk_data_q, last: chunk_last_q};

  // Release cells after their last chunk
  /* verilator lint_off PINCONNECTEMPTY */
  hfg_fifo #(
      .WIDTH($bits(cell_t)),
      .DEPTH(RELEASE_DEPTH)
  ) release_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(release_in_valid),
      .push_data (deliver_tag.number),
      .push_ready(release_in_ready),
      .pop_valid (reader_free_valid),
      .pop_data  (reader_free_cell),
      .pop_ready (free_reader_ready),
      .count     (),
      .full      (),
      .empty     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
