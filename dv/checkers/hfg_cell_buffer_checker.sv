// Cell buffer checker
module hfg_cell_buffer_checker
  import hfg_pkg::*, hfg_build_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    // rotation and bank requests
    input logic                             rotation_phase,
    input bank_t            [NUM_PORTS-1:0] rotation_bank,
    input logic             [NUM_PORTS-1:0] rotation_owned,
    input logic             [NUM_PORTS-1:0] writer_bank_valid,
    input bank_t            [NUM_PORTS-1:0] writer_bank_bank,
    input logic             [NUM_PORTS-1:0] reader_bank_valid,
    input bank_t            [NUM_PORTS-1:0] reader_bank_bank,
    input logic             [NUM_PORTS-1:0] bank_reader_grant,
    input logic             [NUM_PORTS-1:0] bank_reader_valid,
    // cell ownership
    input logic             [NUM_PORTS-1:0] free_writer_grant,
    input cell_t                            free_writer_cell,
    input logic             [NUM_PORTS-1:0] reader_free_valid,
    input cell_t            [NUM_PORTS-1:0] reader_free_cell,
    input logic             [NUM_PORTS-1:0] free_reader_ready,
    input logic                             walker_free_valid,
    input cell_t                            walker_free_cell,
    input logic                             free_walker_ready,
    input cell_count_t                      buffer_free_cells,
    input cell_count_t                      free_cells,
    // frames and records
    input logic             [NUM_PORTS-1:0] rx_buffer_valid,
    input beat_t            [NUM_PORTS-1:0] rx_buffer_beat,
    input logic             [NUM_PORTS-1:0] mode_buffer_decision_valid,
    input header_decision_t [NUM_PORTS-1:0] mode_buffer_decision,
    input logic             [NUM_PORTS-1:0] buffer_mode_tap_free,
    input logic             [NUM_PORTS-1:0] buffer_mode_tail_valid,
    input tail_record_t     [NUM_PORTS-1:0] buffer_mode_tail,
    input logic             [NUM_PORTS-1:0] mode_buffer_tail_ready,
    input logic                             mode_buffer_release_valid,
    input release_req_t                     mode_buffer_release,
    input logic                             buffer_mode_release_ready,
    input logic                             booker_buffer_release_valid,
    input release_req_t                     booker_buffer_release,
    input logic                             buffer_booker_release_ready,
    input logic             [NUM_PORTS-1:0] buffer_launch_tap_valid,
    input beat_t            [NUM_PORTS-1:0] buffer_launch_tap_beat,
    input logic             [NUM_PORTS-1:0] launch_buffer_tap_ready,
    input logic             [NUM_PORTS-1:0] buffer_launch_chunk_valid,
    input read_chunk_t      [NUM_PORTS-1:0] buffer_launch_chunk,
    input logic             [NUM_PORTS-1:0] launch_buffer_chunk_ready
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Bank ownership
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    writer_bank_owned :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        writer_bank_valid[port] |-> !rotation_phase && rotation_owned[port] &&
        writer_bank_bank[port] == rotation_bank[port])
    else $error("writer %0d wrote bank %0d outside its turn", port, writer_bank_bank[port]);

    owner_read_granted :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rotation_phase && reader_bank_valid[port] && rotation_owned[port] &&
        reader_bank_bank[port] == rotation_bank[port] |=> bank_reader_grant[port])
    else $error("reader %0d lost its own bank %0d", port, rotation_bank[port]);

    grant_of_request :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        bank_reader_grant[port] |-> !rotation_phase && reader_bank_valid[port])
    else $error("reader %0d granted a read it did not ask for", port);

    read_data_to_winner :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        bank_reader_grant[port] |-> ##2 bank_reader_valid[port])
    else $error("read data of reader %0d did not come back one step after its grant", port);

    read_data_of_grant :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        bank_reader_valid[port] |-> $past(
        bank_reader_grant[port], 2
    ))
    else $error("read data to reader %0d with no grant", port);

    for (genvar other = port + 1; other < NUM_PORTS; other++) begin : g_other
      no_shared_write_bank :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          writer_bank_valid[port] && writer_bank_valid[other] |->
          writer_bank_bank[port] != writer_bank_bank[other])
      else $error("writers %0d and %0d both wrote bank %0d", port, other, writer_bank_bank[port]);

      no_shared_read_bank :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          bank_reader_grant[port] && bank_reader_grant[other] |->
          reader_bank_bank[port] != reader_bank_bank[other])
      else $error("readers %0d and %0d both read bank %0d", port, other, reader_bank_bank[port]);
    end

    // Handshakes held until taken
    tail_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        buffer_mode_tail_valid[port] && !mode_buffer_tail_ready[port] |=>
        buffer_mode_tail_valid[port] && $stable(
        buffer_mode_tail[port]
    ))
    else $error("tail record of ingress %0d changed before it was taken", port);

    chunk_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        buffer_launch_chunk_valid[port] && !launch_buffer_chunk_ready[port] |=>
        buffer_launch_chunk_valid[port] && $stable(
        buffer_launch_chunk[port]
    ))
    else $error("chunk to egress %0d changed before it was taken", port);

    tap_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        buffer_launch_tap_valid[port] && !launch_buffer_tap_ready[port] &&
        $stable(
        launch_buffer_tap_ready[port]
    ) |=> !buffer_launch_tap_valid[port] || $stable(
        buffer_launch_tap_beat[port]
    ))
    else $error("tap beat to egress %0d changed before it was taken", port);

    tail_ingress :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        buffer_mode_tail_valid[port] |-> 32'(buffer_mode_tail[port].ingress) == port)
    else $error("tail record on port %0d names ingress %0d", port, buffer_mode_tail[port].ingress);

    tail_stored_flags :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        buffer_mode_tail_valid[port] && buffer_mode_tail[port].stored |->
        !buffer_mode_tail[port].no_cell && !buffer_mode_tail[port].overflow)
    else $error("tail record of ingress %0d is stored with no_cell or overflow", port);

    cut_through_needs_tap :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        mode_buffer_decision_valid[port] && mode_buffer_decision[port].cut_through |->
        buffer_mode_tap_free[port])
    else $error("cut-through decision on ingress %0d with no free tap reader", port);
  end

  // Leave no asked-for bank idle
  function automatic logic bank_asked(input logic [NUM_PORTS-1:0] valid,
                                      input bank_t [NUM_PORTS-1:0] bank_of, input int bank);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (valid[port] && bank_of[port] == bank_t'(bank)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic bank_granted(input logic [NUM_PORTS-1:0] valid,
                                        input bank_t [NUM_PORTS-1:0] bank_of,
                                        input logic [NUM_PORTS-1:0] grant, input int bank);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (valid[port] && grant[port] && bank_of[port] == bank_t'(bank)) return 1'b1;
    end
    return 1'b0;
  endfunction

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    read_slot_used :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rotation_phase && bank_asked(
        reader_bank_valid, reader_bank_bank, bank
    ) |=> bank_granted(
        reader_bank_valid, reader_bank_bank, bank_reader_grant, bank
    ))
    else $error("bank %0d left idle while a reader asked for it", bank);
  end

  // Free count in range
  free_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      buffer_free_cells <= cell_count_t'(NUM_CELLS))
  else $error("free count %0d above %0d", buffer_free_cells, NUM_CELLS);

  // Shadow ownership of every cell
  bit [NUM_CELLS-1:0] taken;
  int unsigned taken_count;
  bit allocate_ok;
  bit release_ok;
  int unsigned frames_started[NUM_PORTS];
  int unsigned records_seen[NUM_PORTS];
  int unsigned decisions_seen[NUM_PORTS];
  bit [NUM_PORTS-1:0] in_frame;
  bit [NUM_PORTS-1:0] record_order_ok;
  bit [NUM_PORTS-1:0] decision_order_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken = '0;
      taken_count = 0;
      allocate_ok = 1'b1;
      release_ok = 1'b1;
      in_frame = '0;
      record_order_ok = '1;
      decision_order_ok = '1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        frames_started[port] = 0;
        records_seen[port]   = 0;
        decisions_seen[port] = 0;
      end
    end else begin
      allocate_ok = 1'b1;
      release_ok = 1'b1;
      record_order_ok = '1;
      decision_order_ok = '1;
      if (|free_writer_grant) begin
        if (taken[free_writer_cell]) allocate_ok = 1'b0;
        taken[free_writer_cell] = 1'b1;
        taken_count++;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (reader_free_valid[port] && free_reader_ready[port]) begin
          if (!taken[reader_free_cell[port]]) release_ok = 1'b0;
          taken[reader_free_cell[port]] = 1'b0;
          taken_count--;
        end
      end
      if (walker_free_valid && free_walker_ready) begin
        if (!taken[walker_free_cell]) release_ok = 1'b0;
        taken[walker_free_cell] = 1'b0;
        taken_count--;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rx_buffer_valid[port]) begin
          if (!in_frame[port]) frames_started[port]++;
          in_frame[port] = !rx_buffer_beat[port].last;
        end
        if (mode_buffer_decision_valid[port]) begin
          if (32'(mode_buffer_decision[port].seq) != (decisions_seen[port] % (1 << SEQ_W)) ||
              decisions_seen[port] >= frames_started[port]) begin
            decision_order_ok[port] = 1'b0;
          end
          decisions_seen[port]++;
        end
        if (buffer_mode_tail_valid[port] && mode_buffer_tail_ready[port]) begin
          if (32'(buffer_mode_tail[port].seq) != (records_seen[port] % (1 << SEQ_W)) ||
              records_seen[port] >= frames_started[port]) begin
            record_order_ok[port] = 1'b0;
          end
          records_seen[port]++;
        end
      end
    end
  end

  // No cell handed out twice or released while free
  allocate_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) allocate_ok)
  else $error("cell %0d allocated while not free", free_writer_cell);

  release_taken_cell :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_ok)
  else $error("cell released while already free");

  one_allocation_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(free_writer_grant))
  else $error("two allocations in one cycle");

  // List count agrees with the cells handed out
  list_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(free_cells) == NUM_CELLS - taken_count)
  else $error("free list count %0d, cells taken %0d", free_cells, taken_count);

  list_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_cells <= cell_count_t'(NUM_CELLS))
  else $error("free list count %0d above %0d", free_cells, NUM_CELLS);

  // One tail record per frame, in frame order
  records_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) &record_order_ok)
  else $error("tail record out of frame order");

  decisions_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) &decision_order_ok)
  else $error("header decision out of frame order");

  // Releases presented by the mode selector and booker name a real list
  mode_release_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode_buffer_release_valid && buffer_mode_release_ready |->
      taken[mode_buffer_release.head_cell])
  else $error("mode selector released free cell %0d", mode_buffer_release.head_cell);

  booker_release_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      booker_buffer_release_valid && buffer_booker_release_ready |->
      taken[booker_buffer_release.head_cell])
  else $error("booker released free cell %0d", booker_buffer_release.head_cell);

endmodule
