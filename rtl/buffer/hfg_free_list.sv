// Free cell list
module hfg_free_list
  import hfg_pkg::*, hfg_build_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [NUM_PORTS-1:0] writer_free_request,
    input  logic        [NUM_PORTS-1:0] writer_free_miss,
    output logic        [NUM_PORTS-1:0] free_writer_grant,
    output cell_t                       free_writer_cell,
    output logic        [NUM_PORTS-1:0] free_writer_refuse,
    input  logic        [NUM_PORTS-1:0] reader_free_valid,
    input  cell_t       [NUM_PORTS-1:0] reader_free_cell,
    output logic        [NUM_PORTS-1:0] free_reader_ready,
    input  logic                        walker_free_valid,
    input  cell_t                       walker_free_cell,
    output logic                        free_walker_ready,
    output cell_count_t                 free_cells
);

  localparam int unsigned PACK = 4;
  localparam int unsigned WORDS = NUM_CELLS / PACK;
  localparam int unsigned WORD_W = PACK * CELL_W;
  localparam int unsigned WORD_INDEX_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned WORD_COUNT_W = $clog2(WORDS + 1);
  localparam int unsigned CACHE = 2 * PACK;
  localparam int unsigned CACHE_INDEX_W = $clog2(CACHE);
  localparam int unsigned CACHE_COUNT_W = $clog2(CACHE + 1);
  localparam int unsigned RELEASES = NUM_PORTS + 1;

  typedef logic [WORD_INDEX_W-1:0] word_index_t;
  typedef logic [WORD_COUNT_W-1:0] word_count_t;
  typedef logic [CACHE_INDEX_W-1:0] cache_index_t;
  typedef logic [CACHE_COUNT_W-1:0] cache_count_t;

  if (NUM_CELLS % PACK != 0 || (WORDS & (WORDS - 1)) != 0) begin : g_bad_size
    $error("hfg_free_list needs a power-of-two word count");
  end

  // Fill counter, offer register, caches and RAM pointers
  cell_count_t fill_q;
  logic offer_valid_q;
  cell_t offer_cell_q;
  cell_t [CACHE-1:0] head_cells_q;
  cache_index_t head_read_q;
  cache_index_t head_write_q;
  cache_count_t head_count_q;
  cell_t [CACHE-1:0] tail_cells_q;
  cache_index_t tail_read_q;
  cache_index_t tail_write_q;
  cache_count_t tail_count_q;
  word_index_t word_read_q;
  word_index_t word_write_q;
  word_count_t word_count_q;
  logic read_busy_q;
  cell_count_t free_count_q;

  // Allocation arbiter, serving promised writers first
  logic [NUM_PORTS-1:0] promised_q;
  logic [NUM_PORTS-1:0] allocate_request;
  logic [NUM_PORTS-1:0] allocate_grant;
  logic allocate_any;
  logic [PORT_W-1:0] unused_allocate_index;
  logic take;

  assign allocate_request = (|promised_q) ? writer_free_request & promised_q : writer_free_request;

  hfg_round_robin #(
      .COUNT(NUM_PORTS)
  ) u_allocate (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (allocate_request),
      .advance    (offer_valid_q),
      .grant      (allocate_grant),
      .grant_valid(allocate_any),
      .grant_index(unused_allocate_index)
  );

  assign take = offer_valid_q && allocate_any;
  assign free_writer_grant = offer_valid_q ? allocate_grant : '0;
  assign free_writer_cell = offer_cell_q;

  // Promise a counted cell to each writer that missed a bank slot for want of a spare, or refuse
  // when every counted cell is promised already. A writer thus misses at most one slot per cell.
  localparam int unsigned CLAIM_W = $clog2(2 * NUM_PORTS + 2);

  typedef logic [CLAIM_W-1:0] claim_t;

  logic [NUM_PORTS-1:0] claim_candidate;
  logic [NUM_PORTS-1:0] claim_promise;
  claim_t claim_base;

  assign claim_candidate = writer_free_miss & ~promised_q & ~free_writer_grant;

  // Count the promised cells, and a cell taken now by a writer with no promise
  always_comb begin
    claim_base = claim_t'(take && promised_q == '0);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      claim_base = claim_base + claim_t'(promised_q[port]);
    end
  end

  // Promise in port order while the free count exceeds the claims
  always_comb begin
    claim_t claims;
    claims = claim_base;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      claim_promise[port] = claim_candidate[port] && cell_count_t'(claims) < free_count_q;
      claims = claims + claim_t'(claim_candidate[port]);
    end
  end

  assign free_writer_refuse = claim_candidate & ~claim_promise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promised_q <= '0;
    end else begin
      promised_q <= (promised_q & ~free_writer_grant) | claim_promise;
    end
  end

  // Release arbiter
  logic [RELEASES-1:0] release_request;
  logic [RELEASES-1:0] release_grant;
  logic release_any;
  logic [$clog2(RELEASES)-1:0] release_index;
  logic tail_room;
  logic release_accept;
  cell_t release_cell;

  assign release_request = {walker_free_valid, reader_free_valid};
  assign tail_room = tail_count_q < cache_count_t'(CACHE);

  hfg_round_robin #(
      .COUNT(RELEASES)
  ) u_release (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (release_request),
      .advance    (tail_room),
      .grant      (release_grant),
      .grant_valid(release_any),
      .grant_index(release_index)
  );

  assign release_accept = release_any && tail_room;
  assign free_reader_ready = tail_room ? release_grant[NUM_PORTS-1:0] : '0;
  assign free_walker_ready = tail_room && release_grant[NUM_PORTS];

  assign release_cell = (32'(release_index) < NUM_PORTS) ?
      reader_free_cell[release_index[PORT_W-1:0]] : walker_free_cell;

  // Refill the offer from the fill counter, the head cache or straight from the tail cache
  logic refill;
  logic fill_active;
  logic head_pop;
  logic bypass_pop;
  logic offer_source;

  assign refill = !offer_valid_q || take;
  assign fill_active = fill_q != cell_count_t'(NUM_CELLS);
  assign head_pop = refill && !fill_active && head_count_q != '0;
  assign bypass_pop = refill && !fill_active && head_count_q == '0 && word_count_q == '0 &&
      !read_busy_q && tail_count_q != '0;
  assign offer_source = fill_active || head_pop || bypass_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (refill) begin
      offer_valid_q <= offer_source;
    end
  end

  always_ff @(posedge clk) begin
    if (refill && offer_source) begin
      if (fill_active) begin
        offer_cell_q <= fill_q[CELL_W-1:0];
      end else if (head_pop) begin
        offer_cell_q <= head_cells_q[head_read_q];
      end else begin
        offer_cell_q <= tail_cells_q[tail_read_q];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (refill && fill_active) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // Choose the RAM access, a refill read ahead of a spill write
  logic read_issue;
  logic spill;
  logic [WORD_W-1:0] spill_word;
  logic [WORD_W-1:0] read_word;

  assign read_issue = word_count_q != '0 && !read_busy_q && head_count_q <= cache_count_t'(PACK);
  assign spill = !read_issue && !bypass_pop && tail_count_q >= cache_count_t'(PACK) &&
      word_count_q != word_count_t'(WORDS);

  always_comb begin
    for (int unsigned slot = 0; slot < PACK; slot++) begin
      spill_word[slot*CELL_W+:CELL_W] = tail_cells_q[tail_read_q+cache_index_t'(slot)];
    end
  end

  hfg_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_ram (
      .clk         (clk),
      .enable      (read_issue || spill),
      .write_enable(spill),
      .address     (spill ? word_write_q : word_read_q),
      .write_data  (spill_word),
      .read_data   (read_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q  <= 1'b0;
      word_read_q  <= '0;
      word_write_q <= '0;
      word_count_q <= '0;
    end else begin
      read_busy_q <= read_issue;
      if (read_issue) begin
        word_read_q <= word_read_q + 1'b1;
      end
      if (spill) begin
        word_write_q <= word_write_q + 1'b1;
      end
      if (read_issue != spill) begin
        word_count_q <= spill ? word_count_q + 1'b1 : word_count_q - 1'b1;
      end
    end
  end

  // Head cache, filled a word at a time
  always_ff @(posedge clk) begin
    if (read_busy_q) begin
      for (int unsigned slot = 0; slot < PACK; slot++) begin
        head_cells_q[head_write_q+cache_index_t'(slot)] <= read_word[slot*CELL_W+:CELL_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_read_q  <= '0;
      head_write_q <= '0;
      head_count_q <= '0;
    end else begin
      if (head_pop) begin
        head_read_q <= head_read_q + 1'b1;
      end
      if (read_busy_q) begin
        head_write_q <= head_write_q + cache_index_t'(PACK);
      end
      if (read_busy_q || head_pop) begin
        head_count_q <= head_count_q + (read_busy_q ? cache_count_t'(PACK) : '0) -
            cache_count_t'(head_pop);
      end
    end
  end

  // Tail cache, taking one release per cycle
  always_ff @(posedge clk) begin
    if (release_accept) begin
      tail_cells_q[tail_write_q] <= release_cell;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_read_q  <= '0;
      tail_write_q <= '0;
      tail_count_q <= '0;
    end else begin
      if (release_accept) begin
        tail_write_q <= tail_write_q + 1'b1;
      end
      if (spill || bypass_pop) begin
        tail_read_q <= tail_read_q + (spill ? cache_index_t'(PACK) : cache_index_t'(1));
      end
      if (release_accept || spill || bypass_pop) begin
        tail_count_q <= tail_count_q + cache_count_t'(release_accept) -
            (spill ? cache_count_t'(PACK) : '0) - cache_count_t'(bypass_pop);
      end
    end
  end

  // Free count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= cell_count_t'(NUM_CELLS);
    end else if (take != release_accept) begin
      free_count_q <= take ? free_count_q - 1'b1 : free_count_q + 1'b1;
    end
  end

  assign free_cells = free_count_q;

endmodule
