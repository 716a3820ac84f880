// Flow rate status pipeline
module hfg_flow_rate
  import hfg_pkg::*;
  import hfg_classifier_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       table_rate_valid,
    input  rate_tag_t                  table_rate_tag,
    input  port_t                      table_rate_ingress,
    input  port_t                      table_rate_egress,
    input  frame_len_t                 table_rate_max_len,
    input  byte_time_t [NUM_PORTS-1:0] time_rate_byte_time,
    output logic                       rate_table_valid,
    output rate_tag_t                  rate_table_tag,
    output logic                       rate_table_allowed
);

  // Slices of the byte time difference for the multiply
  localparam int unsigned SLICE_W = 14;
  localparam int unsigned SLICES = (BYTE_TIME_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PRODUCT_W = FRAME_LEN_W + SLICE_W;
  localparam int unsigned SIDE_W = FRAME_LEN_W + BYTE_TIME_W;
  localparam int unsigned PADDED_W = SLICES * SLICE_W;

  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [SIDE_W-1:0] side_t;

  localparam side_t LAG_SLACK = side_t'(CT_LAG_SLACK_BYTES);
  localparam side_t LEAD_SLACK = side_t'(CT_LEAD_SLACK_BYTES);

  // Input stage
  logic                       valid_in_q;
  rate_tag_t                  tag_in_q;
  port_t                      ingress_in_q;
  port_t                      egress_in_q;
  frame_len_t                 max_len_in_q;

  // Difference stage
  logic                       ports_known;
  byte_time_t                 ingress_time;
  byte_time_t                 egress_time;
  byte_time_t                 lag;
  logic       [BYTE_TIME_W:0] lead;
  logic                       valid_difference_q;
  rate_tag_t                  tag_difference_q;
  logic                       known_difference_q;
  logic                       slower_difference_q;
  frame_len_t                 max_len_difference_q;
  byte_time_t                 difference_q;
  byte_time_t                 reference_q;

  // Product stage
  logic       [ PADDED_W-1:0] difference_padded;
  logic                       valid_product_q;
  rate_tag_t                  tag_product_q;
  logic                       known_product_q;
  product_t   [   SLICES-1:0] products_q;
  side_t                      slack_q;

  // Sum stage
  side_t                      demand;
  logic                       valid_sum_q;
  rate_tag_t                  tag_sum_q;
  logic                       known_sum_q;
  side_t                      demand_q;
  side_t                      slack_sum_q;

  // Register the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_in_q <= 1'b0;
    end else begin
      valid_in_q <= table_rate_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (table_rate_valid) begin
      tag_in_q <= table_rate_tag;
      ingress_in_q <= table_rate_ingress;
      egress_in_q <= table_rate_egress;
      max_len_in_q <= table_rate_max_len;
    end
  end

  // Select the byte times and take their difference both ways
  if (2 ** $bits(port_t) > NUM_PORTS) begin : g_port_check
    assign ports_known = (ingress_in_q < port_t'(NUM_PORTS)) && (egress_in_q < port_t'(NUM_PORTS));
  end else begin : g_port_full
    assign ports_known = 1'b1;
  end

  always_comb begin
    ingress_time = '0;
    egress_time  = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (ingress_in_q == port_t'(port)) begin
        ingress_time = time_rate_byte_time[port];
      end
      if (egress_in_q == port_t'(port)) begin
        egress_time = time_rate_byte_time[port];
      end
    end
  end

  assign lag  = egress_time - ingress_time;
  assign lead = {1'b0, ingress_time} - {1'b0, egress_time};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_difference_q <= 1'b0;
    end else begin
      valid_difference_q <= valid_in_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_in_q) begin
      tag_difference_q <= tag_in_q;
      known_difference_q <= ports_known;
      max_len_difference_q <= max_len_in_q;

      // The egress is slower when its byte time is longer
      slower_difference_q <= lead[BYTE_TIME_W];
      difference_q <= lead[BYTE_TIME_W] ? lag : lead[BYTE_TIME_W-1:0];
      reference_q <= lead[BYTE_TIME_W] ? egress_time : ingress_time;
    end
  end

  // Multiply the maximum length by each slice, and the reference byte time by its slack
  always_comb begin
    difference_padded = '0;
    difference_padded[BYTE_TIME_W-1:0] = difference_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_product_q <= 1'b0;
    end else begin
      valid_product_q <= valid_difference_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_difference_q) begin
      tag_product_q   <= tag_difference_q;
      known_product_q <= known_difference_q;
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        products_q[slice] <= product_t'(max_len_difference_q) *
            product_t'(difference_padded[slice*SLICE_W+:SLICE_W]);
      end
      slack_q <= slower_difference_q ? side_t'(reference_q) * LAG_SLACK :
          side_t'(reference_q) * LEAD_SLACK;
    end
  end

  // Add the slice products
  always_comb begin
    demand = '0;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      demand = demand + (side_t'(products_q[slice]) << (slice * SLICE_W));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_sum_q <= 1'b0;
    end else begin
      valid_sum_q <= valid_product_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_product_q) begin
      tag_sum_q <= tag_product_q;
      known_sum_q <= known_product_q;
      demand_q <= demand;
      slack_sum_q <= slack_q;
    end
  end

  // Compare the length difference with the slack
  assign rate_table_valid = valid_sum_q;
  assign rate_table_tag = tag_sum_q;
  assign rate_table_allowed = known_sum_q && (demand_q <= slack_sum_q);

endmodule
