// Header record queue of one port
module hfg_header_queue
  import hfg_pkg::*;
  import hfg_classifier_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     parser_queue_push,
    input  header_key_t                              parser_queue_key,
    input  header_info_t                             parser_queue_info,
    input  logic              [CORRECTION_BYTES-1:0] parser_queue_correction_write,
    input  correction_bytes_t                        parser_queue_correction_data,
    output logic                                     queue_arbiter_next_request,
    output logic                                     queue_arbiter_next_record,
    output header_key_t                              queue_arbiter_next_key,
    output seq_t                                     queue_arbiter_next_seq,
    input  logic                                     arbiter_queue_issue,
    input  logic                                     class_queue_release,
    output header_info_t                             queue_class_info,
    output corr_t                                    queue_class_correction
);

  localparam overflow_count_t OVERFLOW_MAX = '1;

  // Records
  header_key_t       [HEADER_DEPTH-1:0] key_q;
  header_info_t      [HEADER_DEPTH-1:0] info_q;
  correction_bytes_t [HEADER_DEPTH-1:0] correction_q;
  correction_bytes_t [HEADER_DEPTH-1:0] correction_d;
  logic              [HEADER_DEPTH-1:0] correction_enable;

  // Pointers and overflow frames
  header_pointer_t                      push_pointer_q;
  header_pointer_t                      issue_pointer_q;
  header_pointer_t                      release_pointer_q;
  header_pointer_t                      push_pointer_d;
  header_pointer_t                      issue_pointer_d;
  overflow_count_t                      overflow_count_q;
  overflow_count_t                      overflow_count_d;
  seq_t                                 overflow_seq_q;
  seq_t                                 overflow_seq_d;
  header_index_t                        target_q;
  logic                                 target_valid_q;

  header_pointer_t                      held;
  logic                                 full;
  logic                                 pending;
  logic                                 overflow;
  logic                                 push_record;
  logic                                 push_overflow;
  logic                                 issue_record;
  logic                                 issue_overflow;
  header_index_t                        push_index;
  header_index_t                        head_index_d;
  header_index_t                        release_index;

  assign held = push_pointer_q - release_pointer_q;
  assign full = (held == header_pointer_t'(HEADER_DEPTH));
  assign pending = (push_pointer_q != issue_pointer_q);
  assign overflow = (overflow_count_q != '0);
  assign push_index = push_pointer_q[HEADER_W-1:0];
  assign release_index = release_pointer_q[HEADER_W-1:0];

  // Queue a record while there is room and no overflow frame waits ahead of it
  assign push_record = parser_queue_push && !full && !overflow;
  assign push_overflow = parser_queue_push && !push_record;
  assign issue_record = arbiter_queue_issue && pending;
  assign issue_overflow = arbiter_queue_issue && !pending && overflow;

  // Advance the pointers
  assign push_pointer_d = push_pointer_q + header_pointer_t'(push_record);
  assign issue_pointer_d = issue_pointer_q + header_pointer_t'(issue_record);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_pointer_q <= '0;
    end else if (push_record) begin
      push_pointer_q <= push_pointer_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pointer_q <= '0;
    end else if (issue_record) begin
      issue_pointer_q <= issue_pointer_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pointer_q <= '0;
    end else if (class_queue_release) begin
      release_pointer_q <= release_pointer_q + 1'b1;
    end
  end

  // Count the frames that found the queue full
  always_comb begin
    overflow_count_d = overflow_count_q;
    overflow_seq_d   = overflow_seq_q;
    if (push_overflow && !overflow) begin
      overflow_seq_d = parser_queue_info.seq;
    end else if (issue_overflow) begin
      overflow_seq_d = overflow_seq_q + 1'b1;
    end
    if (push_overflow && overflow_count_q != OVERFLOW_MAX) begin
      overflow_count_d = overflow_count_d + 1'b1;
    end
    if (issue_overflow) begin
      overflow_count_d = overflow_count_d - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_count_q <= '0;
      overflow_seq_q   <= '0;
    end else if (push_overflow || issue_overflow) begin
      overflow_count_q <= overflow_count_d;
      overflow_seq_q   <= overflow_seq_d;
    end
  end

  // Store the record
  always_ff @(posedge clk) begin
    if (push_record) begin
      key_q[push_index]  <= parser_queue_key;
      info_q[push_index] <= parser_queue_info;
    end
  end

  // Direct the correction bytes to the record of the frame being received
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
      target_valid_q <= 1'b0;
    end else if (parser_queue_push) begin
      target_q <= push_index;
      target_valid_q <= push_record;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < HEADER_DEPTH; index++) begin
      correction_d[index] = correction_q[index];
      correction_enable[index] = 1'b0;
      if (push_record && push_index == header_index_t'(index)) begin
        correction_d[index] = '0;
        correction_enable[index] = 1'b1;
      end else if (target_valid_q && target_q == header_index_t'(index)) begin
        for (int unsigned position = 0; position < CORRECTION_BYTES; position++) begin
          if (parser_queue_correction_write[position]) begin
            correction_d[index][position] = parser_queue_correction_data[position];
            correction_enable[index] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < HEADER_DEPTH; index++) begin
      if (correction_enable[index]) begin
        correction_q[index] <= correction_d[index];
      end
    end
  end

  // Offer the request of the next cycle, taking a record pushed in this one
  assign head_index_d = issue_pointer_d[HEADER_W-1:0];
  assign queue_arbiter_next_record = (push_pointer_d != issue_pointer_d);
  assign queue_arbiter_next_request = queue_arbiter_next_record || (overflow_count_d != '0);
  assign queue_arbiter_next_key = (push_record && push_index == head_index_d) ? parser_queue_key :
      key_q[head_index_d];
  assign queue_arbiter_next_seq = overflow_seq_d;

  // Read the oldest record, with the correction bytes of this cycle merged in
  assign queue_class_info = info_q[release_index];
  assign queue_class_correction = correction_value(correction_d[release_index]);

endmodule
