// Slotted lookup arbiter
module hfg_lookup_arbiter
  import hfg_pkg::*;
  import hfg_classifier_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [NUM_PORTS-1:0] queue_arbiter_next_request,
    input  logic        [NUM_PORTS-1:0] queue_arbiter_next_record,
    input  header_key_t [NUM_PORTS-1:0] queue_arbiter_next_key,
    input  seq_t        [NUM_PORTS-1:0] queue_arbiter_next_seq,
    output logic        [NUM_PORTS-1:0] arbiter_queue_issue,
    output logic                        arbiter_table_valid,
    output flow_key_t                   arbiter_table_key,
    output logic                        arbiter_class_valid,
    output port_t                       arbiter_class_port,
    output logic                        arbiter_class_record,
    output seq_t                        arbiter_class_seq
);

  localparam port_t LAST_SLOT = port_t'(NUM_PORTS - 1);

  port_t       slot_q;
  port_t       slot_next;
  logic        next_request;
  logic        next_record;
  header_key_t next_key;
  seq_t        next_seq;
  logic        request_s0_q;
  logic        record_s0_q;
  header_key_t key_s0_q;
  seq_t        seq_s0_q;

  // Step the slot every cycle, starting at port 0 after reset
  assign slot_next = (slot_q == LAST_SLOT) ? '0 : slot_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_next;
    end
  end

  // Fetch the request of the next slot owner one cycle early, so the compare starts from flops
  always_comb begin
    next_request = 1'b0;
    next_record = 1'b0;
    next_key = '0;
    next_seq = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (slot_next == port_t'(port)) begin
        next_request = queue_arbiter_next_request[port];
        next_record = queue_arbiter_next_record[port];
        next_key = queue_arbiter_next_key[port];
        next_seq = queue_arbiter_next_seq[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_s0_q <= 1'b0;
      record_s0_q  <= 1'b0;
    end else begin
      request_s0_q <= next_request;
      record_s0_q  <= next_record;
    end
  end

  always_ff @(posedge clk) begin
    if (next_request) begin
      key_s0_q <= next_key;
      seq_s0_q <= next_seq;
    end
  end

  // Issue the slot owner's request
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      arbiter_queue_issue[port] = request_s0_q && (slot_q == port_t'(port));
    end
  end

  assign arbiter_table_valid = request_s0_q && record_s0_q;

  always_comb begin
    arbiter_table_key.ingress = slot_q;
    arbiter_table_key.da = key_s0_q.da;
    arbiter_table_key.vid = key_s0_q.vid;
    arbiter_table_key.ethertype = key_s0_q.ethertype;
  end

  assign arbiter_class_valid = request_s0_q;
  assign arbiter_class_port = slot_q;
  assign arbiter_class_record = record_s0_q;
  assign arbiter_class_seq = seq_s0_q;

endmodule
