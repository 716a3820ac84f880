// Free list ownership proof
module hfg_formal_free_list
  import hfg_pkg::*;
  import hfg_build_pkg::*;
#(
    // Also prove that a promised writer gets its cell before its missed bank comes round again
    parameter bit GRANT_WAIT = 1'b0
) (
    input logic                  clk,
    input logic  [NUM_PORTS-1:0] free_request,
    input logic  [NUM_PORTS-1:0] free_miss,
    input logic  [NUM_PORTS-1:0] free_reader_valid,
    input cell_t [NUM_PORTS-1:0] free_reader_cell,
    input logic                  free_walker_valid,
    input cell_t                 free_walker_cell
);

  logic                        started_q = 1'b0;
  logic                        rst_n;
  logic        [NUM_PORTS-1:0] free_writer_grant;
  cell_t                       free_writer_cell;
  logic        [NUM_PORTS-1:0] free_writer_refuse;
  logic        [NUM_PORTS-1:0] free_reader_ready;
  logic                        free_walker_ready;
  cell_count_t                 free_cells;
  logic        [NUM_CELLS-1:0] owned_q;
  logic        [NUM_CELLS-1:0] released;
  logic        [NUM_PORTS-1:0] reader_held_q;
  cell_t       [NUM_PORTS-1:0] reader_cell_q;
  logic                        walker_held_q;
  cell_t                       walker_cell_q;
  logic                        allocate;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  hfg_free_list free_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .writer_free_request(free_request),
      .writer_free_miss   (free_miss),
      .free_writer_grant  (free_writer_grant),
      .free_writer_cell   (free_writer_cell),
      .free_writer_refuse (free_writer_refuse),
      .reader_free_valid  (free_reader_valid),
      .reader_free_cell   (free_reader_cell),
      .free_reader_ready  (free_reader_ready),
      .walker_free_valid  (free_walker_valid),
      .walker_free_cell   (free_walker_cell),
      .free_walker_ready  (free_walker_ready),
      .free_cells         (free_cells)
  );

  // Requests hold until granted, and a miss follows a write-phase cycle in which the writer asked
  // in vain, so misses come in every other cycle
  logic [NUM_PORTS-1:0] request_open_q;
  logic                 phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_open_q <= '0;
      phase_q <= 1'b0;
    end else begin
      request_open_q <= free_request & ~free_writer_grant;
      phase_q <= !phase_q;
    end
  end

  always_comb begin
    if (!rst_n || phase_q) begin
      assume (free_miss == '0);
    end
    assume ((request_open_q & ~free_request) == '0);
    assume ((free_miss & ~request_open_q) == '0);
  end

  // Releases hold until taken, and only the owner of a cell releases it, once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_held_q <= '0;
      walker_held_q <= 1'b0;
    end else begin
      reader_held_q <= free_reader_valid & ~free_reader_ready;
      walker_held_q <= free_walker_valid && !free_walker_ready;
    end
    reader_cell_q <= free_reader_cell;
    walker_cell_q <= free_walker_cell;
  end

  always_comb begin
    if (!rst_n) begin
      assume (free_reader_valid == '0 && !free_walker_valid);
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (reader_held_q[port]) begin
        assume (free_reader_valid[port] && free_reader_cell[port] == reader_cell_q[port]);
      end
      if (free_reader_valid[port]) begin
        assume (owned_q[free_reader_cell[port]]);
        if (free_walker_valid) begin
          assume (free_reader_cell[port] != free_walker_cell);
        end
        for (int unsigned other = port + 1; other < NUM_PORTS; other++) begin
          if (free_reader_valid[other]) begin
            assume (free_reader_cell[port] != free_reader_cell[other]);
          end
        end
      end
    end
    if (walker_held_q) begin
      assume (free_walker_valid && free_walker_cell == walker_cell_q);
    end
    if (free_walker_valid) begin
      assume (owned_q[free_walker_cell]);
    end
  end

  // Follow which cells are handed out
  assign allocate = |free_writer_grant;

  always_comb begin
    released = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (free_reader_valid[port] && free_reader_ready[port]) begin
        released[free_reader_cell[port]] = 1'b1;
      end
    end
    if (free_walker_valid && free_walker_ready) begin
      released[free_walker_cell] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q & ~released) | (allocate ? (NUM_CELLS'(1) << free_writer_cell) : '0);
    end
  end

  // Hold every cell exactly once: with a writer, or in one place of the free list
  localparam int unsigned PACK = 4;
  localparam int unsigned WORDS = NUM_CELLS / PACK;
  localparam int unsigned CACHE = 2 * PACK;
  localparam int unsigned PLACES = 1 + 2 * CACHE + (WORDS + 1) * PACK;

  logic  [PLACES-1:0] place_valid;
  cell_t [PLACES-1:0] place_cell;
  logic               fill_active;
  logic  [      31:0] stored_count;

  // List the places of the free list that hold a cell
  always_comb begin
    place_valid[0] = free_list.offer_valid_q;
    place_cell[0]  = free_list.offer_cell_q;
    for (int unsigned age = 0; age < CACHE; age++) begin
      place_valid[1+age] = age < 32'(free_list.head_count_q);
      place_cell[1+age] = free_list.head_cells_q[3'(free_list.head_read_q+3'(age))];
      place_valid[1+CACHE+age] = age < 32'(free_list.tail_count_q);
      place_cell[1+CACHE+age] = free_list.tail_cells_q[3'(free_list.tail_read_q+3'(age))];
    end
    for (int unsigned age = 0; age < WORDS; age++) begin
      for (int unsigned slot = 0; slot < PACK; slot++) begin
        place_valid[1+2*CACHE+age*PACK+slot] = age < 32'(free_list.word_count_q);
        place_cell[1+2*CACHE+age*PACK+slot] =
            free_list.u_ram.memory[2'(free_list.word_read_q + 2'(age))][slot*CELL_W+:CELL_W];
      end
    end
    for (int unsigned slot = 0; slot < PACK; slot++) begin
      place_valid[1+2*CACHE+WORDS*PACK+slot] = free_list.read_busy_q;
      place_cell[1+2*CACHE+WORDS*PACK+slot]  = free_list.u_ram.read_data_q[slot*CELL_W+:CELL_W];
    end
  end

  assign fill_active  = free_list.fill_q != cell_count_t'(NUM_CELLS);
  assign stored_count = NUM_CELLS - 32'(free_list.fill_q) + 32'($countones(place_valid));

  always_comb begin
    if (rst_n) begin
      // Keep the pointers and counts of the free list consistent
      assert (32'(free_list.fill_q) <= NUM_CELLS);
      assert (32'(free_list.head_count_q) <= CACHE);
      assert (32'(free_list.tail_count_q) <= CACHE);
      assert (32'(free_list.word_count_q) + 32'(free_list.read_busy_q) <= WORDS);
      assert (free_list.head_write_q - free_list.head_read_q == 3'(free_list.head_count_q));
      assert (free_list.tail_write_q - free_list.tail_read_q == 3'(free_list.tail_count_q));
      assert (free_list.word_write_q - free_list.word_read_q == 2'(free_list.word_count_q));
      if (free_list.read_busy_q) begin
        assert (32'(free_list.head_count_q) <= PACK);
      end
      assert (stored_count == 32'(free_list.free_count_q));

      // Cells the fill counter has not handed out yet are held nowhere else
      for (int unsigned number = 0; number < NUM_CELLS; number++) begin
        if (fill_active && cell_count_t'(number) >= free_list.fill_q) begin
          assert (!owned_q[number]);
        end
      end

      // A cell in the free list is held by nobody, lies below the fill counter and lies there once
      for (int unsigned place = 0; place < PLACES; place++) begin
        if (place_valid[place]) begin
          assert (!owned_q[place_cell[place]]);
          assert (!fill_active || cell_count_t'(place_cell[place]) < free_list.fill_q);
          for (int unsigned other = place + 1; other < PLACES; other++) begin
            if (place_valid[other]) begin
              assert (place_cell[place] != place_cell[other]);
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // No cell is handed out twice, and every handout is one writer's
      if (allocate) begin
        assert (!owned_q[free_writer_cell]);
        assert ($countones(free_writer_grant) == 1);
      end

      // No cell is lost: the free count is the number of cells nobody holds
      assert (32'(free_cells) == NUM_CELLS - $countones(owned_q));

      // Every promise is backed by a counted cell, and a promised writer still asks for it
      assert (32'($countones(free_list.promised_q)) <= 32'(free_list.free_count_q));
      assert ((free_list.promised_q & ~free_request) == '0);
    end
  end

  // Count the cycles each writer has held its promise
  localparam int unsigned GRANT_LIMIT = 2 * ROTATION_POSITIONS - 3;

  logic [NUM_PORTS-1:0][$clog2(GRANT_LIMIT+2)-1:0] promise_age_q;

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n || !free_list.promised_q[port]) begin
        promise_age_q[port] <= '0;
      end else if (32'(promise_age_q[port]) <= GRANT_LIMIT) begin
        promise_age_q[port] <= promise_age_q[port] + 1'b1;
      end
    end
  end

  if (GRANT_WAIT) begin : g_grant_wait
    always_comb begin
      if (rst_n) begin
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (free_list.promised_q[port]) begin
            assert (32'(promise_age_q[port]) <= GRANT_LIMIT);
          end
        end
      end
    end
  end

endmodule
