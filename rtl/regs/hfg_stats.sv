// Statistics
module hfg_stats
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_regs_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  classifier_event_t [NUM_PORTS-1:0] class_stats_event,
    input  buffer_event_t     [NUM_PORTS-1:0] buffer_stats_event,
    input  mode_event_t       [NUM_PORTS-1:0] mode_stats_event,
    input  booker_event_t     [NUM_PORTS-1:0] booker_stats_event,
    input  launcher_event_t   [NUM_PORTS-1:0] launch_stats_event,
    input  cell_count_t                       buffer_free_cells,
    input  logic                              pon_stats_late,
    input  logic                              pon_stats_skip,
    input  logic                              regs_stats_read_valid,
    input  counter_read_t                     regs_stats_read,
    output logic                              stats_regs_read_valid,
    output word_t                             stats_regs_read_data,
    input  logic                              regs_stats_watermark_reset,
    output cell_count_t                       stats_regs_free_cells,
    output cell_count_t                       stats_regs_free_low,
    output stats_error_t                      stats_regs_error
);

  localparam int unsigned WIDE_W = BYTE_COUNT_W;

  typedef logic [WIDE_W-1:0] wide_t;

  logic         [          NUM_PORTS-1:0][NUM_COUNTERS-1:0] event_valid;
  logic         [          NUM_PORTS-1:0][NUM_COUNTERS-1:0] event_valid_q;
  logic         [          NUM_PORTS-1:0]                   runt_both_q;
  frame_len_t   [          NUM_PORTS-1:0]                   rx_bytes_q;
  frame_len_t   [          NUM_PORTS-1:0]                   tx_bytes_q;
  wide_t        [          NUM_PORTS-1:0][NUM_COUNTERS-1:0] count_base;
  logic         [          NUM_PORTS-1:0][NUM_COUNTERS-1:0] count_carry;
  logic         [NUM_GLOBAL_COUNTERS-1:0]                   global_valid_q;
  wide_t        [NUM_GLOBAL_COUNTERS-1:0]                   global_base;
  logic         [NUM_GLOBAL_COUNTERS-1:0]                   global_carry;
  logic         [          NUM_PORTS-1:0]                   port_selected;
  wide_t                                                    select_base;
  logic                                                     select_carry;

  logic                                                     select_valid_q;
  wide_t                                                    select_base_q;
  logic                                                     select_carry_q;
  logic                                                     select_bytes_q;
  logic                                                     select_high_q;
  wide_t                                                    select_value;
  logic                                                     read_valid_q;
  word_t                                                    read_data_q;
  word_t                                                    high_latch_q;

  cell_count_t                                              free_cells_q;
  cell_count_t                                              free_low_q;
  stats_error_t                                             error_any;
  stats_error_t                                             error_q;

  // Map event fields to counters
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      event_valid[port][COUNTER_RX_FRAMES]        = class_stats_event[port].rx_frame;
      event_valid[port][COUNTER_RX_BYTES]         = class_stats_event[port].rx_frame;
      event_valid[port][COUNTER_FCS_ERRORS]       = class_stats_event[port].fcs_error;
      event_valid[port][COUNTER_LOOKUP_MISS]      = class_stats_event[port].lookup_miss;
      event_valid[port][COUNTER_FLOW_DROP]        = class_stats_event[port].flow_drop;
      event_valid[port][COUNTER_NO_CELL_DROP]     = buffer_stats_event[port].no_cell_drop;
      event_valid[port][COUNTER_OVERFLOW_DROP]    = buffer_stats_event[port].overflow_drop;
      event_valid[port][COUNTER_TAP_FAULT]        = buffer_stats_event[port].tap_fault;
      event_valid[port][COUNTER_CUT_THROUGH]      = mode_stats_event[port].cut_through;
      event_valid[port][COUNTER_STORE_FORWARD]    = mode_stats_event[port].store_forward;
      event_valid[port][COUNTER_FCS_DROP]         = mode_stats_event[port].fcs_drop;
      event_valid[port][COUNTER_RUNT_DROP]        = class_stats_event[port].runt_drop ||
                                                    mode_stats_event[port].runt_drop;
      event_valid[port][COUNTER_OVERSIZE_DROP]    = mode_stats_event[port].oversize_drop;
      event_valid[port][COUNTER_RESERVE_DROP]     = mode_stats_event[port].reserve_drop;
      event_valid[port][COUNTER_DISABLED_DROP]    = mode_stats_event[port].disabled_drop;
      event_valid[port][COUNTER_CT_BAD_TAIL_DROP] = launch_stats_event[port].ct_bad_tail_drop;
      event_valid[port][COUNTER_QUEUE_FULL_DROP]  = booker_stats_event[port].queue_full_drop;
      event_valid[port][COUNTER_NO_GAP_DROP]      = booker_stats_event[port].no_gap_drop;
      event_valid[port][COUNTER_COMMIT_REFUSED]   = booker_stats_event[port].commit_refused;
      event_valid[port][COUNTER_TX_FRAMES]        = launch_stats_event[port].tx_frame;
      event_valid[port][COUNTER_TX_BYTES]         = launch_stats_event[port].tx_frame;
      event_valid[port][COUNTER_STOMP]            = launch_stats_event[port].stomp;
      event_valid[port][COUNTER_LATE_LAUNCH]      = launch_stats_event[port].late_launch;
      event_valid[port][COUNTER_LATE_DROP]        = launch_stats_event[port].late_drop;
      event_valid[port][COUNTER_ADMIT_DROP]       = class_stats_event[port].admit_drop;
    end
  end

  // Register the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q  <= '0;
      global_valid_q <= '0;
      runt_both_q    <= '0;
      rx_bytes_q     <= '0;
      tx_bytes_q     <= '0;
    end else begin
      event_valid_q  <= event_valid;
      global_valid_q <= {pon_stats_skip, pon_stats_late};
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        runt_both_q[port] <= class_stats_event[port].runt_drop && mode_stats_event[port].runt_drop;
        if (class_stats_event[port].rx_frame) begin
          rx_bytes_q[port] <= class_stats_event[port].rx_bytes;
        end
        if (launch_stats_event[port].tx_frame) begin
          tx_bytes_q[port] <= launch_stats_event[port].tx_bytes;
        end
      end
    end
  end

  // Counters
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : gen_counter
      if (counter == COUNTER_RX_BYTES || counter == COUNTER_TX_BYTES) begin : gen_bytes
        hfg_stats_counter #(
            .COUNT_W (BYTE_COUNT_W),
            .SPLIT_W (BYTE_SPLIT_W),
            .AMOUNT_W(FRAME_LEN_W)
        ) u_counter (
            .clk(clk),
            .rst_n(rst_n),
            .event_count_valid(event_valid_q[port][counter]),
            .event_count_amount((counter == COUNTER_RX_BYTES) ? rx_bytes_q[port] : tx_bytes_q[port]),
            .count_base(count_base[port][counter]),
            .count_carry(count_carry[port][counter])
        );
      end else if (counter == COUNTER_RUNT_DROP) begin : gen_runts
        // Count two when a runt at the header and a runt at the tail meet in one cycle
        logic [EVENT_COUNT_W-1:0] base;
        hfg_stats_counter #(
            .COUNT_W (EVENT_COUNT_W),
            .SPLIT_W (EVENT_SPLIT_W),
            .AMOUNT_W(2)
        ) u_counter (
            .clk               (clk),
            .rst_n             (rst_n),
            .event_count_valid (event_valid_q[port][counter]),
            .event_count_amount(runt_both_q[port] ? 2'd2 : 2'd1),
            .count_base        (base),
            .count_carry       (count_carry[port][counter])
        );
        assign count_base[port][counter] = WIDE_W'(base);
      end else begin : gen_events
        logic [EVENT_COUNT_W-1:0] base;
        hfg_stats_counter #(
            .COUNT_W (EVENT_COUNT_W),
            .SPLIT_W (EVENT_SPLIT_W),
            .AMOUNT_W(1)
        ) u_counter (
            .clk               (clk),
            .rst_n             (rst_n),
            .event_count_valid (event_valid_q[port][counter]),
            .event_count_amount(1'b1),
            .count_base        (base),
            .count_carry       (count_carry[port][counter])
        );
        assign count_base[port][counter] = WIDE_W'(base);
      end
    end
  end

  // Global PON counters
  for (genvar counter = 0; counter < NUM_GLOBAL_COUNTERS; counter++) begin : gen_global
    logic [EVENT_COUNT_W-1:0] base;
    hfg_stats_counter #(
        .COUNT_W (EVENT_COUNT_W),
        .SPLIT_W (EVENT_SPLIT_W),
        .AMOUNT_W(1)
    ) u_counter (
        .clk               (clk),
        .rst_n             (rst_n),
        .event_count_valid (global_valid_q[counter]),
        .event_count_amount(1'b1),
        .count_base        (base),
        .count_carry       (global_carry[counter])
    );
    assign global_base[counter] = WIDE_W'(base);
  end

  // Select the counter and its pending carry in one cycle
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_selected[port] = (regs_stats_read.port == port_t'(port));
    end
    select_base  = '0;
    select_carry = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
        if (port_selected[port] && regs_stats_read.counter == COUNTER_INDEX_W'(counter)) begin
          select_base  = count_base[port][counter];
          select_carry = count_carry[port][counter];
        end
      end
    end
    for (int unsigned counter = 0; counter < NUM_GLOBAL_COUNTERS; counter++) begin
      if (regs_stats_read.counter == COUNTER_INDEX_W'(NUM_COUNTERS + counter)) begin
        select_base  = global_base[counter];
        select_carry = global_carry[counter];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_base_q  <= '0;
      select_carry_q <= 1'b0;
      select_bytes_q <= 1'b0;
      select_high_q  <= 1'b0;
    end else begin
      select_valid_q <= regs_stats_read_valid;
      if (regs_stats_read_valid) begin
        select_base_q  <= select_base;
        select_carry_q <= select_carry;
        select_bytes_q <= counter_counts_bytes(regs_stats_read.counter);
        select_high_q  <= regs_stats_read.high;
      end
    end
  end

  // Resolve the carry, return the low word and latch the high word
  always_comb begin
    select_value = select_base_q;
    if (select_carry_q) begin
      select_value = select_base_q + (select_bytes_q ? (WIDE_W'(1) << BYTE_SPLIT_W) :
                                                       (WIDE_W'(1) << EVENT_SPLIT_W));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_data_q  <= '0;
      high_latch_q <= '0;
    end else begin
      read_valid_q <= select_valid_q;
      if (select_valid_q) begin
        if (select_high_q) begin
          read_data_q <= high_latch_q;
        end else begin
          read_data_q  <= select_value[APB_DATA_W-1:0];
          high_latch_q <= select_value[WIDE_W-1:APB_DATA_W];
        end
      end
    end
  end

  // Track the free-cell level and its low watermark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cells_q <= cell_count_t'(NUM_CELLS);
      free_low_q   <= cell_count_t'(NUM_CELLS);
    end else begin
      free_cells_q <= buffer_free_cells;
      if (regs_stats_watermark_reset) begin
        free_low_q <= free_cells_q;
      end else if (free_cells_q < free_low_q) begin
        free_low_q <= free_cells_q;
      end
    end
  end

  // Combine error events of all ports
  always_comb begin
    error_any = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      error_any.no_cell |= event_valid_q[port][COUNTER_NO_CELL_DROP];
      error_any.tap_fault |= event_valid_q[port][COUNTER_TAP_FAULT];
      error_any.commit_refused |= event_valid_q[port][COUNTER_COMMIT_REFUSED];
      error_any.late_launch |= event_valid_q[port][COUNTER_LATE_LAUNCH];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else begin
      error_q <= error_any;
    end
  end

  assign stats_regs_read_valid = read_valid_q;
  assign stats_regs_read_data  = read_data_q;
  assign stats_regs_free_cells = free_cells_q;
  assign stats_regs_free_low   = free_low_q;
  assign stats_regs_error      = error_q;

endmodule
