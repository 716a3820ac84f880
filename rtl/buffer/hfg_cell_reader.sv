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
    input  logic        rotation_reader_phase,
    input  bank_t       rotation_reader_next_bank,
    input  logic        rotation_reader_next_owned,
    output logic        reader_bank_valid,
    output bank_t       reader_bank_bank,
    output cell_t       reader_bank_cell,
    input  logic        bank_reader_grant,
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
  localparam int unsigned RELEASE_DEPTH = 2;
  localparam int unsigned WINDOW_DEPTH = 4;
  localparam int unsigned REORDER_SLOTS = 64;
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

  // Window entry, with the slot pointer's wrap bit kept for the age compare
  typedef struct packed {
    cell_t         number;
    slot_pointer_t slot;
  } window_entry_t;

  // Bank read request
  typedef struct packed {
    logic          valid;
    bank_t         bank;
    window_entry_t entry;
  } bank_request_t;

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
  typedef bank_flags_t [NUM_BANKS-1:0] bank_matrix_t;
  typedef window_mask_t [NUM_BANKS-1:0] window_masks_t;
  typedef window_entry_t [WINDOW_DEPTH-1:0] bank_queue_t;
  typedef bank_queue_t [NUM_BANKS-1:0] window_entries_t;
  typedef window_entry_t [NUM_BANKS-1:0] bank_entries_t;
  typedef logic [REORDER_SLOTS-1:0] slot_flags_t;
  typedef slot_tag_t [REORDER_SLOTS-1:0] slot_tags_t;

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

  // Bank read choice
  bank_flags_t head_valid;
  bank_entries_t head_entry;
  bank_flags_t next_valid;
  bank_entries_t next_entry;
  bank_matrix_t head_older;
  bank_flags_t oldest_kept;
  bank_flags_t oldest_taken;
  bank_flags_t request_flags;
  bank_request_t choice_kept;
  bank_request_t choice_taken;
  bank_request_t choice_kept_q;
  bank_request_t choice_taken_q;
  bank_request_t request_q;
  bank_t own_bank_q;
  logic own_valid_q;
  logic grant;
  slot_t return_slot_q;
  logic read_return;

  // Reorder slots
  slot_flags_t slot_full_q;
  slot_tags_t slot_tag_q;
  logic slot_ram_enable;
  slot_t slot_ram_address;
  chunk_data_t slot_ram_data;

  // Delivery
  slot_t deliver_slot;
  slot_tag_t deliver_tag;
  logic deliver;
  logic release_in_valid;
  logic release_in_ready;
  logic load_pending_q;
  logic load_last_q;
  logic chunk_valid_q;
  logic chunk_last_q;
  chunk_data_t chunk_data_q;

  // Accept requests once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept_q <= 1'b0;
    else if (!accept_q) accept_q <= 1'b1;
  end

  // Every handshake output is also gated by the reset itself. A reset held from power-up reaches
  // the flops only at the first clock edge, and the outputs must be quiet before it.
  assign request_push_valid  = launch_reader_valid && accept_q;
  assign reader_launch_ready = request_push_ready && accept_q && rst_n;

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
  assign reader_link_valid = walk_state_q == WALK_LINK_REQUEST && rst_n;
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

  // Update the bank queues
  // A granted request is always the head of its bank queue, because only grants pop a queue.
  assign grant = bank_reader_grant && request_q.valid;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      window_push[bank] = fill_insert && fill_bank == bank_t'(bank);
      window_pop[bank] = grant && request_q.bank == bank_t'(bank);
      window_kept[bank] = window_pop[bank] ? window_valid_q[bank] >> 1 : window_valid_q[bank];
      window_place[bank] = ~window_kept[bank] & ((window_kept[bank] << 1) | window_mask_t'(1));
      window_valid_d[bank] = window_kept[bank] | (window_push[bank] ? window_place[bank] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_valid_q <= '0;
    else if (fill_insert || grant) window_valid_q <= window_valid_d;
  end

  assign fill_entry = '{number: fill_record_q.number, slot: insert_pointer_q};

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

  // Order the bank heads by age
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      head_valid[bank] = window_valid_q[bank][0];
      head_entry[bank] = window_entry_q[bank][0];
      next_valid[bank] = window_valid_q[bank][1];
      next_entry[bank] = window_entry_q[bank][1];
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int other = 0; other < NUM_BANKS; other++) begin
        slot_pointer_t distance;
        distance = head_entry[bank].slot - head_entry[other].slot;
        head_older[bank][other] = distance[SLOT_W];
      end
    end
  end

  // Find the oldest head, with and without the bank of the pending request
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      request_flags[bank] = request_q.valid && request_q.bank == bank_t'(bank);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      oldest_kept[bank]  = head_valid[bank];
      oldest_taken[bank] = head_valid[bank] && !request_flags[bank];
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (other != bank) begin
          oldest_kept[bank] = oldest_kept[bank] && (!head_valid[other] || head_older[bank][other]);
          oldest_taken[bank] = oldest_taken[bank] &&
              (!head_valid[other] || request_flags[other] || head_older[bank][other]);
        end
      end
    end
  end

  // Hold the bank owned in the next step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_bank_q  <= '0;
      own_valid_q <= 1'b0;
    end else if (!rotation_reader_phase) begin
      own_bank_q  <= rotation_reader_next_bank;
      own_valid_q <= rotation_reader_next_owned;
    end
  end

  // Prepare the next request for either answer to the pending one
  // The owned bank comes first because the owner always wins it. Otherwise the reader asks for the
  // oldest head. When the pending request wins, its bank is asked again only if nothing else waits.
  always_comb begin
    bank_t own;
    own = own_bank_q;

    choice_kept = '0;
    if (own_valid_q && head_valid[own]) begin
      choice_kept = '{valid: 1'b1, bank: own, entry: head_entry[own]};
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (oldest_kept[bank])
          choice_kept = '{valid: 1'b1, bank: bank_t'(bank), entry: head_entry[bank]};
      end
    end

    choice_taken = '0;
    if (own_valid_q && request_flags[own] && next_valid[own]) begin
      choice_taken = '{valid: 1'b1, bank: own, entry: next_entry[own]};
    end else if (own_valid_q && !request_flags[own] && head_valid[own]) begin
      choice_taken = '{valid: 1'b1, bank: own, entry: head_entry[own]};
    end else if (oldest_taken != '0) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (oldest_taken[bank])
          choice_taken = '{valid: 1'b1, bank: bank_t'(bank), entry: head_entry[bank]};
      end
    end else if (request_q.valid && next_valid[request_q.bank]) begin
      choice_taken = '{valid: 1'b1, bank: request_q.bank, entry: next_entry[request_q.bank]};
    end
  end

  // Register both choices in the read-phase cycle and pick one when the answer comes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_kept_q <= '0;
      choice_taken_q <= '0;
      request_q <= '0;
    end else if (rotation_reader_phase) begin
      choice_kept_q  <= choice_kept;
      choice_taken_q <= choice_taken;
    end else begin
      request_q <= grant ? choice_taken_q : choice_kept_q;
    end
  end

  assign reader_bank_valid = request_q.valid && rst_n;
  assign reader_bank_bank  = request_q.bank;
  assign reader_bank_cell  = request_q.entry.number;

  // Remember the slot of a granted read, whose data comes back one step later
  always_ff @(posedge clk) begin
    if (grant) return_slot_q <= request_q.entry.slot[SLOT_W-1:0];
  end

  assign read_return = bank_reader_valid;

  // Deliver in frame order
  // Returned data is written in write-phase cycles and slots are read in read-phase cycles, so a
  // one-port RAM holds the slots.
  assign deliver_slot = deliver_pointer_q[SLOT_W-1:0];
  assign deliver_tag = slot_tag_q[deliver_slot];
  assign deliver = rotation_reader_phase && slot_full_q[deliver_slot] &&
      (!chunk_valid_q || launch_reader_chunk_ready) &&
      (!deliver_tag.release_cell || release_in_ready);
  assign release_in_valid = deliver && deliver_tag.release_cell;

  // Fill and drain slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q <= '0;
      deliver_pointer_q <= '0;
    end else begin
      for (int index = 0; index < REORDER_SLOTS; index++) begin
        if (read_return && return_slot_q == slot_t'(index)) slot_full_q[index] <= 1'b1;
        else if (deliver && deliver_slot == slot_t'(index)) slot_full_q[index] <= 1'b0;
      end
      if (deliver) deliver_pointer_q <= deliver_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_insert) slot_tag_q[fill_slot] <= fill_tag;
  end

  assign slot_ram_enable  = read_return || deliver;
  assign slot_ram_address = read_return ? return_slot_q : deliver_slot;

  hfg_ram_sp #(
      .WIDTH(CHUNK_W),
      .DEPTH(REORDER_SLOTS)
  ) u_slots (
      .clk         (clk),
      .enable      (slot_ram_enable),
      .write_enable(read_return),
      .address     (slot_ram_address),
      .write_data  (bank_reader_data),
      .read_data   (slot_ram_data)
  );

  // Hold the outgoing chunk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b0;
      load_last_q <= 1'b0;
      chunk_valid_q <= 1'b0;
      chunk_last_q <= 1'b0;
    end else begin
      if (deliver || load_pending_q) load_pending_q <= deliver;
      if (deliver) load_last_q <= deliver_tag.last;
      if (load_pending_q) begin
        chunk_valid_q <= 1'b1;
        chunk_last_q  <= load_last_q;
      end else if (launch_reader_chunk_ready) begin
        chunk_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_pending_q) chunk_data_q <= slot_ram_data;
  end

  assign reader_launch_chunk_valid = chunk_valid_q && rst_n;
  assign reader_launch_chunk = '{data: chunk_data_q, last: chunk_last_q};

  // Release cells after their last chunk
  logic release_out_valid;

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
      .pop_valid (release_out_valid),
      .pop_data  (reader_free_cell),
      .pop_ready (free_reader_ready),
      .count     (),
      .full      (),
      .empty     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign reader_free_valid = release_out_valid && rst_n;

endmodule
