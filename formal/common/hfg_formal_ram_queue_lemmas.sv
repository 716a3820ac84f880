// RAM queue invariants for induction
module hfg_formal_ram_queue_lemmas #(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 32,
    localparam int unsigned WORDS     = DEPTH / 2,
    localparam int unsigned POINTER_W = $clog2(WORDS),
    localparam int unsigned COUNT_W   = $clog2(DEPTH) + 1,
    localparam int unsigned SLOTS     = 2 * WORDS + 7
) (
    input  logic                            rst_n,
    input  logic [          1:0]            front_count_q,
    input  logic [          1:0][WIDTH-1:0] front_q,
    input  logic                            pending_valid_q,
    input  logic [    WIDTH-1:0]            pending_q,
    input  logic                            write_q,
    input  logic [  2*WIDTH-1:0]            write_data_q,
    input  logic [POINTER_W-1:0]            write_pointer_q,
    input  logic [POINTER_W-1:0]            read_pointer_q,
    input  logic [  POINTER_W:0]            stored_q,
    input  logic                            reading_q,
    input  logic [  2*WIDTH-1:0]            read_data,
    input  logic [  2*WIDTH-1:0]            memory         [WORDS],
    input  logic [  COUNT_W-1:0]            count_q,
    output logic [    SLOTS-1:0]            slot_live,
    output logic [    SLOTS-1:0][WIDTH-1:0] slot_entry
);

  // Keep the count on the places that hold requests
  always_comb begin
    if (rst_n) begin
      assert (32'(count_q) <= DEPTH);
      assert (front_count_q <= 2'd2);
      assert (32'(stored_q) + 32'(write_q) <= WORDS);
      assert (write_pointer_q - read_pointer_q == POINTER_W'(stored_q));
      assert (32'(count_q) == 32'(front_count_q) + 32'(pending_valid_q) + 2 * 32'(stored_q) +
              2 * 32'(reading_q) + 2 * 32'(write_q));
      if (reading_q) begin
        assert (front_count_q == '0);
      end
      if (write_q) begin
        assert (!pending_valid_q);
      end
    end
  end

  // List every place that holds a request, in no particular order
  always_comb begin
    slot_live = '0;
    slot_entry = '0;
    slot_live[0] = front_count_q != '0;
    slot_entry[0] = front_q[0];
    slot_live[1] = front_count_q == 2'd2;
    slot_entry[1] = front_q[1];
    slot_live[2] = pending_valid_q;
    slot_entry[2] = pending_q;
    slot_live[3] = reading_q;
    slot_entry[3] = read_data[WIDTH-1:0];
    slot_live[4] = reading_q;
    slot_entry[4] = read_data[2*WIDTH-1:WIDTH];
    slot_live[5] = write_q;
    slot_entry[5] = write_data_q[WIDTH-1:0];
    slot_live[6] = write_q;
    slot_entry[6] = write_data_q[2*WIDTH-1:WIDTH];
    for (int unsigned word = 0; word < WORDS; word++) begin
      logic [POINTER_W-1:0] age;
      age = POINTER_W'(word) - read_pointer_q;
      slot_live[7+2*word] = (POINTER_W + 1)'(age) < stored_q;
      slot_entry[7+2*word] = memory[word][WIDTH-1:0];
      slot_live[8+2*word] = (POINTER_W + 1)'(age) < stored_q;
      slot_entry[8+2*word] = memory[word][2*WIDTH-1:WIDTH];
    end
  end

endmodule

bind hfg_ram_queue hfg_formal_ram_queue_lemmas #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) queue_lemmas (
    .rst_n          (rst_n),
    .front_count_q  (front_count_q),
    .front_q        (front_q),
    .pending_valid_q(pending_valid_q),
    .pending_q      (pending_q),
    .write_q        (write_q),
    .write_data_q   (write_data_q),
    .write_pointer_q(write_pointer_q),
    .read_pointer_q (read_pointer_q),
    .stored_q       (stored_q),
    .reading_q      (reading_q),
    .read_data      (read_data),
    .memory         (storage.memory),
    .count_q        (count_q),
    .slot_live      (),
    .slot_entry     ()
);
