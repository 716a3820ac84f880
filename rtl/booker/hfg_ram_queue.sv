// Calendar queue in RAM
module hfg_ram_queue #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 32,
    parameter  bit          STAGED  = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    input  logic [  WIDTH-1:0] push_data,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head,
    input  logic               pop,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned WORDS = DEPTH / 2;
  localparam int unsigned POINTER_W = $clog2(WORDS);
  localparam int unsigned STORED_W = POINTER_W + 1;

  // Two requests per RAM word, the older one in the low half
  typedef logic [WIDTH-1:0] entry_t;

  typedef struct packed {
    entry_t newer;
    entry_t older;
  } pair_t;

  typedef logic [1:0] front_count_t;

  // Front of the queue: the head and the request behind it
  entry_t       [          1:0] front_q;
  entry_t       [          1:0] front_next;
  front_count_t                 front_count_q;
  front_count_t                 front_count_next;
  front_count_t                 remaining;

  // Request waiting for a partner before it is written
  logic                         pending_valid_q;
  entry_t                       pending_q;

  // RAM words
  logic         [POINTER_W-1:0] write_pointer_q;
  logic         [POINTER_W-1:0] read_pointer_q;
  logic         [ STORED_W-1:0] stored_q;
  logic                         reading_q;
  logic                         direct;
  logic                         pending_to_front;
  logic                         push_to_front;
  logic                         push_behind;
  logic                         pair;
  logic                         write_q;
  logic                         write;
  logic                         read;
  pair_t                        write_data;
  pair_t                        write_data_q;
  pair_t                        read_data;
  logic         [  COUNT_W-1:0] count_q;

  if ((DEPTH % 2) != 0 || WORDS < 2) begin : g_bad_depth
    $error("hfg_ram_queue needs an even depth of at least 4");
  end

  // Move requests straight to the front while nothing older is stored or on its way
  assign remaining = front_count_q - front_count_t'(pop);
  assign direct = !reading_q && !(STAGED && write_q) && (stored_q == '0);
  assign pending_to_front = direct && pending_valid_q && (remaining < 2'd2);
  assign push_to_front = direct && push_valid && (!pending_valid_q || pending_to_front) &&
      ((remaining + front_count_t'(pending_to_front)) < 2'd2);
  assign push_behind = push_valid && !push_to_front;

  // Write a pair on every second push, so a refill read never waits more than a cycle
  // A staged queue writes the pair a cycle after its second push, to keep a late push off the
  // RAM and fill count paths.
  assign pair = push_behind && pending_valid_q && !pending_to_front;
  assign write = STAGED ? write_q : pair;
  assign write_data = STAGED ? write_data_q : '{newer: push_data, older: pending_q};
  assign read = !write && !reading_q && (stored_q != '0) && (remaining == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= STAGED && pair;
    end
  end

  // Capture while an entry waits for its partner, which every pair needs, to keep the push off
  // the enables
  always_ff @(posedge clk) begin
    if (STAGED && pending_valid_q) begin
      write_data_q.newer <= push_data;
      write_data_q.older <= pending_q;
    end
  end

  hfg_ram_sp #(
      .WIDTH($bits(pair_t)),
      .DEPTH(WORDS)
  ) storage (
      .clk         (clk),
      .enable      (write || read),
      .write_enable(write),
      .address     (write ? write_pointer_q : read_pointer_q),
      .write_data  (write_data),
      .read_data   (read_data)
  );

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (write) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (read) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (write != read) begin
      stored_q <= write ? stored_q + 1'b1 : stored_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
    end else begin
      reading_q <= read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_valid != pop) begin
      count_q <= push_valid ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Keep a request alone until its partner comes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else if (pair) begin
      pending_valid_q <= 1'b0;
    end else if (push_behind) begin
      pending_valid_q <= 1'b1;
    end else if (pending_to_front) begin
      pending_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push_behind && !pair) begin
      pending_q <= push_data;
    end
  end

  // Shift out the popped head, then append in age order
  always_comb begin
    front_next = front_q;
    if (pop) begin
      front_next[0] = front_q[1];
    end
    front_count_next = remaining;
    if (reading_q) begin
      front_next[0] = read_data.older;
      front_next[1] = read_data.newer;
      front_count_next = 2'd2;
    end else begin
      if (pending_to_front) begin
        front_next[front_count_next[0]] = pending_q;
        front_count_next = front_count_next + 1'b1;
      end
      if (push_to_front) begin
        front_next[front_count_next[0]] = push_data;
        front_count_next = front_count_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_count_q <= '0;
    end else begin
      front_count_q <= front_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pop || reading_q || pending_to_front || push_to_front) begin
      front_q <= front_next;
    end
  end

  assign head_valid = front_count_q != '0;
  assign head = front_q[0];
  assign count = count_q;

endmodule
