// Cell reader checker
module hfg_cell_reader_checker
  import hfg_pkg::*;
#(
    parameter int unsigned REORDER_SLOTS = 16
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // ports of the reader
    input logic                                    launch_reader_valid,
    input read_req_t                               launch_reader_req,
    input logic                                    reader_launch_ready,
    input logic                                    reader_launch_chunk_valid,
    input read_chunk_t                             reader_launch_chunk,
    input logic                                    launch_reader_chunk_ready,
    input logic                                    rotation_reader_phase,
    input bank_t                                   rotation_reader_next_bank,
    input logic                                    rotation_reader_next_owned,
    input logic                                    reader_bank_valid,
    input bank_t                                   reader_bank_bank,
    input cell_t                                   reader_bank_cell,
    input logic                                    bank_reader_grant,
    input logic                                    bank_reader_valid,
    input logic                                    reader_link_valid,
    input cell_t                                   reader_link_cell,
    input logic                                    link_reader_ready,
    input logic                                    link_reader_valid,
    input cell_t                                   link_reader_next,
    input logic                                    reader_free_valid,
    input cell_t                                   reader_free_cell,
    input logic                                    free_reader_ready,
    // internals of the reader
    input logic                                    fill_insert,
    input bank_t                                   fill_bank,
    input cell_t                                   fill_cell,
    input logic        [$clog2(REORDER_SLOTS)-1:0] fill_slot,
    input logic                                    fill_last,
    input logic                                    fill_release,
    input logic                                    grant,
    input logic        [  $clog2(REORDER_SLOTS):0] request_slot,
    input logic        [$clog2(REORDER_SLOTS)-1:0] return_slot,
    input logic                                    deliver,
    input logic        [$clog2(REORDER_SLOTS)-1:0] deliver_slot,
    input logic        [  $clog2(REORDER_SLOTS):0] slots_reserved,
    input logic        [        REORDER_SLOTS-1:0] slot_full,
    input logic        [                      1:0] walk_state,
    input logic                                    walk_push,
    input logic                                    record_in_ready
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int unsigned SLOT_W = $clog2(REORDER_SLOTS);
  localparam int unsigned FRAME_DEPTH = 64;
  // The oldest reserved chunk is first in its bank queue, so the reader asks for it at the latest
  // in the next step that owns its bank, and the owner always wins. The choice is made a cycle
  // before the step and the data is in its slot READ_LATENCY cycles after the step starts.
  localparam int unsigned READ_LATENCY = 5;
  localparam int unsigned HEAD_WAIT_LIMIT = 2 * ROTATION_POSITIONS + READ_LATENCY + 1;
  localparam int unsigned MAX_FRAME_CELLS = (MAX_FRAME_CHUNKS + CHUNKS_PER_CELL - 1) / CHUNKS_PER_CELL;

  // Frames in flight, indexed by frame number modulo FRAME_DEPTH
  int    frame_chunks          [  FRAME_DEPTH];
  bank_t frame_bank            [  FRAME_DEPTH];
  cell_t frame_cell            [  FRAME_DEPTH] [MAX_FRAME_CELLS];
  int    frame_returned        [  FRAME_DEPTH] [MAX_FRAME_CELLS];

  // Reserved slots
  bank_t slot_bank             [REORDER_SLOTS];
  cell_t slot_cell             [REORDER_SLOTS];
  int    slot_frame            [REORDER_SLOTS];
  int    slot_chunk            [REORDER_SLOTS];

  // Progress counters
  int    frames_accepted;
  int    link_request_frame;
  int    link_request_index;
  int    link_return_frame;
  int    link_return_index;
  int    insert_frame;
  int    insert_chunk;
  int    insert_count;
  int    out_frame;
  int    out_chunk;
  int    release_frame;
  int    release_index;
  int    reads_outstanding;
  int    links_outstanding;
  int    chunks_held;
  int    head_wait;
  bit    slot_read             [REORDER_SLOTS];

  // Expected values for the next event of each kind
  bank_t expect_insert_bank;
  cell_t expect_insert_cell;
  logic  expect_insert_last;
  logic  expect_insert_release;
  logic  expect_insert_known;
  cell_t expect_link_cell;
  logic  expect_out_last;
  cell_t expect_release_cell;
  logic  expect_release_read;
  int    reserved_offset;

  function automatic int cells_of(int chunks);
    return (chunks + CHUNKS_PER_CELL - 1) / CHUNKS_PER_CELL;
  endfunction

  function automatic int chunks_in_cell(int chunks, int index);
    int rest;
    rest = chunks - index * CHUNKS_PER_CELL;
    return (rest > CHUNKS_PER_CELL) ? CHUNKS_PER_CELL : rest;
  endfunction

  // Derive the expected values
  always_comb begin
    int frame;
    frame = insert_frame % FRAME_DEPTH;
    expect_insert_known = (insert_frame < frames_accepted) &&
        ((insert_chunk / CHUNKS_PER_CELL == 0) ||
         (link_return_frame > insert_frame) ||
         (link_return_frame == insert_frame &&
          link_return_index > insert_chunk / CHUNKS_PER_CELL));
    expect_insert_bank = frame_bank[frame] + bank_t'(insert_chunk % CHUNKS_PER_CELL);
    expect_insert_cell = frame_cell[frame][insert_chunk/CHUNKS_PER_CELL];
    expect_insert_last = insert_chunk == frame_chunks[frame] - 1;
    expect_insert_release = expect_insert_last ||
        (insert_chunk % CHUNKS_PER_CELL == CHUNKS_PER_CELL - 1);
    expect_link_cell = frame_cell[link_request_frame%FRAME_DEPTH][link_request_index];
    expect_out_last = out_chunk == frame_chunks[out_frame%FRAME_DEPTH] - 1;
    expect_release_cell = frame_cell[release_frame%FRAME_DEPTH][release_index];
    expect_release_read = frame_returned[release_frame%FRAME_DEPTH][release_index] ==
        chunks_in_cell(frame_chunks[release_frame%FRAME_DEPTH], release_index);
    reserved_offset = int'(slot_distance(request_slot[SLOT_W-1:0], deliver_slot));
  end

  function automatic logic [SLOT_W-1:0] slot_distance(logic [SLOT_W-1:0] slot,
                                                      logic [SLOT_W-1:0] base);
    return slot - base;
  endfunction

  // Follow the reader
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_accepted = 0;
      link_request_frame = 0;
      link_request_index = 0;
      link_return_frame = 0;
      link_return_index = 1;
      insert_frame = 0;
      insert_chunk = 0;
      insert_count = 0;
      out_frame = 0;
      out_chunk = 0;
      release_frame = 0;
      release_index = 0;
      reads_outstanding = 0;
      links_outstanding = 0;
      chunks_held = 0;
      head_wait = 0;
      for (int index = 0; index < REORDER_SLOTS; index++) slot_read[index] = 0;
    end else begin
      // Accept a frame
      if (launch_reader_valid && reader_launch_ready) begin
        int frame;
        int length;
        frame = frames_accepted % FRAME_DEPTH;
        length = int'(launch_reader_req.length);
        frame_chunks[frame] = (length == 0) ? 1 : (length + CHUNK_BYTES - 1) / CHUNK_BYTES;
        frame_bank[frame] = launch_reader_req.start_bank;
        frame_cell[frame][0] = launch_reader_req.head_cell;
        for (int index = 0; index < MAX_FRAME_CELLS; index++) frame_returned[frame][index] = 0;
        frames_accepted++;
      end

      // Count link requests and file link data
      if (reader_link_valid && link_reader_ready) begin
        links_outstanding++;
        link_request_index++;
      end
      while (link_request_frame < frames_accepted && link_request_index >= cells_of(
          frame_chunks[link_request_frame%FRAME_DEPTH]
      ) - 1) begin
        link_request_frame++;
        link_request_index = 0;
      end
      if (link_reader_valid) begin
        links_outstanding--;
        frame_cell[link_return_frame%FRAME_DEPTH][link_return_index] = link_reader_next;
        link_return_index++;
      end

      // Move past frames with no link left to return
      // This runs every cycle, not only on link data, because a run of single-cell frames takes no
      // link read and would otherwise leave the pointer on entries that newer frames have reused.
      while (link_return_frame < frames_accepted && link_return_index >= cells_of(
          frame_chunks[link_return_frame%FRAME_DEPTH]
      )) begin
        link_return_frame++;
        link_return_index = 1;
      end

      // Reserve slots
      if (fill_insert) begin
        slot_bank[fill_slot]  = expect_insert_bank;
        slot_cell[fill_slot]  = expect_insert_cell;
        slot_frame[fill_slot] = insert_frame;
        slot_chunk[fill_slot] = insert_chunk;
        insert_count++;
        insert_chunk++;
        if (insert_chunk == frame_chunks[insert_frame%FRAME_DEPTH]) begin
          insert_frame++;
          insert_chunk = 0;
        end
      end

      // Follow bank reads
      if (grant) begin
        slot_read[request_slot[SLOT_W-1:0]] = 1;
        reads_outstanding++;
        chunks_held++;
      end
      if (deliver) slot_read[deliver_slot] = 0;
      if (bank_reader_valid) begin
        reads_outstanding--;
        frame_returned[slot_frame[return_slot]%FRAME_DEPTH][slot_chunk[return_slot]/CHUNKS_PER_CELL]++;
      end

      // Time the oldest reserved chunk
      if (slots_reserved != '0 && !slot_full[deliver_slot]) head_wait++;
      else head_wait = 0;

      // Follow delivered chunks
      if (reader_launch_chunk_valid && launch_reader_chunk_ready) begin
        chunks_held--;
        out_chunk++;
        if (out_chunk == frame_chunks[out_frame%FRAME_DEPTH]) begin
          out_frame++;
          out_chunk = 0;
        end
      end

      // Follow released cells
      if (reader_free_valid && free_reader_ready) begin
        release_index++;
        if (release_index == cells_of(frame_chunks[release_frame%FRAME_DEPTH])) begin
          release_frame++;
          release_index = 0;
        end
      end
    end
  end

  // Rotation seen by the reader
  property rotation_step_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen) rotation_reader_phase |-> !$past(
        rotation_reader_phase
    ) && $stable(
        rotation_reader_next_bank
    ) && $stable(
        rotation_reader_next_owned
    );
  endproperty
  assert property (rotation_step_held)
  else $error("rotation inputs changed inside a step");

  // Bank requests
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !rotation_reader_phase |-> $stable(
      reader_bank_valid
  ) && $stable(
      reader_bank_bank
  ) && $stable(
      reader_bank_cell
  ) && $stable(
      request_slot
  ))
  else $error("bank request changed before the answer to it");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reader_bank_valid |-> reader_bank_bank == slot_bank[request_slot[SLOT_W-1:0]] &&
      reader_bank_cell == slot_cell[request_slot[SLOT_W-1:0]])
  else
    $error(
        "bank request for bank %0d cell %0d, slot %0d holds bank %0d cell %0d",
        reader_bank_bank,
        reader_bank_cell,
        request_slot,
        slot_bank[request_slot[SLOT_W-1:0]],
        slot_cell[request_slot[SLOT_W-1:0]]
    );

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reader_bank_valid |-> !slot_read[request_slot[SLOT_W-1:0]])
  else $error("bank request for slot %0d, which was read already", request_slot);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant |-> bank_reader_grant && !rotation_reader_phase)
  else $error("read taken without a grant in a write-phase cycle");

  // Slot RAM, one port shared by phase
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bank_reader_valid |-> !rotation_reader_phase)
  else $error("bank data in a read-phase cycle");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) deliver |-> rotation_reader_phase)
  else $error("slot read in a write-phase cycle");

  // Window insertion in frame order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_insert |-> expect_insert_known)
  else $error("chunk inserted before its frame or cell is known");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_insert |-> fill_bank == expect_insert_bank && fill_cell == expect_insert_cell &&
      fill_last == expect_insert_last && fill_release == expect_insert_release &&
      fill_slot == insert_count[SLOT_W-1:0])
  else
    $error(
        "chunk %0d of frame %0d inserted as bank %0d cell %0d",
        insert_chunk,
        insert_frame,
        fill_bank,
        fill_cell
    );

  // Reads only into reserved and empty slots
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant |-> !slot_full[request_slot[SLOT_W-1:0]] && reserved_offset < int'(slots_reserved))
  else $error("read granted into slot %0d, which is not reserved or not empty", request_slot);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reads_outstanding + $countones(
      slot_full
  ) <= int'(slots_reserved) && int'(slots_reserved) <= REORDER_SLOTS)
  else
    $error(
        "%0d reads outstanding with %0d slots full and %0d reserved",
        reads_outstanding,
        $countones(
            slot_full
        ),
        slots_reserved
    );

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) chunks_held <= REORDER_SLOTS + 1)
  else $error("%0d chunks read and not delivered", chunks_held);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_wait <= HEAD_WAIT_LIMIT)
  else $error("oldest reserved chunk not read after %0d cycles", head_wait);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bank_reader_valid |-> reads_outstanding > 0)
  else $error("bank data with no read outstanding");

  // Chunks out in frame order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reader_launch_chunk_valid |-> out_frame < frames_accepted)
  else $error("chunk delivered with no frame requested");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reader_launch_chunk_valid |-> reader_launch_chunk.last == expect_out_last)
  else
    $error(
        "last flag %0b on chunk %0d of frame %0d", reader_launch_chunk.last, out_chunk, out_frame
    );

  // Links
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reader_link_valid |-> reader_link_cell == expect_link_cell)
  else $error("link read of cell %0d, expected %0d", reader_link_cell, expect_link_cell);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) link_reader_valid |-> links_outstanding > 0)
  else $error("link data with no link read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_reader_valid |-> link_return_frame < frames_accepted)
  else $error("link data with no frame waiting for a link");

  // Cells released once, in list order, after all their chunks were read
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reader_free_valid |-> release_frame < frames_accepted && reader_free_cell == expect_release_cell)
  else $error("cell %0d released, expected %0d", reader_free_cell, expect_release_cell);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reader_free_valid |-> expect_release_read)
  else $error("cell %0d released before all its chunks were read", reader_free_cell);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_frame == frames_accepted && !reader_free_valid |-> release_frame == frames_accepted)
  else $error("frames delivered but %0d cells not released", frames_accepted - release_frame);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frames_accepted - release_frame < FRAME_DEPTH &&
      frames_accepted - link_return_frame < FRAME_DEPTH)
  else $error("checker frame table overflow");

  // Handshake stability
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      launch_reader_valid && !reader_launch_ready |=> launch_reader_valid &&
      $stable(
      launch_reader_req
  ))
  else $error("read request withdrawn or changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reader_launch_chunk_valid && !launch_reader_chunk_ready |=> reader_launch_chunk_valid &&
      $stable(
      reader_launch_chunk
  ))
  else $error("chunk withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reader_link_valid && !link_reader_ready |=> reader_link_valid && $stable(
      reader_link_cell
  ))
  else $error("link request withdrawn or changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reader_free_valid && !free_reader_ready |=> reader_free_valid && $stable(
      reader_free_cell
  ))
  else $error("release withdrawn or changed before it was accepted");

  // Walker state
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(walk_state))
  else $error("link walker state unknown out of reset");

  // Internal queues
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) walk_push |-> record_in_ready)
  else $error("cell record pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bank_reader_valid |-> $past(
      grant, 2
  ) && return_slot == $past(
      request_slot[SLOT_W-1:0], 2
  ))
  else $error("bank data for slot %0d one step after no grant of it", return_slot);

  // Quiet in reset
  assert property (@(posedge clk) !rst_n |-> !reader_launch_ready && !reader_launch_chunk_valid &&
      !reader_bank_valid && !reader_link_valid && !reader_free_valid)
  else $error("reader active in reset");

endmodule
