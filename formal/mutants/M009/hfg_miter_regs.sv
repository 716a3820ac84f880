// Register block mutant miter
module hfg_miter_regs
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_time_pkg::*;
  import hfg_pon_pkg::*;
  import hfg_booker_pkg::*;
  import hfg_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    input logic time_regs_convert_ready,
    input logic time_regs_convert_valid,
    input lt_t time_regs_convert_lt,
    input logic time_regs_convert_error,
    input fine_incr_t time_regs_incr,
    input logic time_regs_busy,
    input lt_t time_lt,
    input tod_t time_tod,
    input byte_time_t [NUM_PORTS-1:0] time_byte_time,
    input logic pon_regs_pattern_ready,
    input logic pon_regs_commit_refused,
    input logic [NUM_PON_PATTERNS-1:0] pon_regs_active,
    input logic [NUM_PORTS-1:0] booker_regs_window_pending,
    input logic stats_regs_read_valid,
    input word_t stats_regs_read_data,
    input cell_count_t stats_regs_free_cells,
    input cell_count_t stats_regs_free_low,
    input stats_error_t stats_regs_error
);

  // Outputs of one copy
  typedef struct packed {
    logic [APB_DATA_W-1:0] apb_prdata;
    logic apb_pready;
    logic apb_pslverr;
    logic irq;
    config_t regs_config;
    logic regs_class_flow_write;
    flow_t regs_class_flow_index;
    flow_entry_t regs_class_flow_entry;
    byte_time_t [NUM_PORTS-1:0] regs_time_byte_time;
    logic [NUM_PORTS-1:0] regs_time_byte_time_write;
    incr_t regs_time_incr;
    logic regs_time_incr_write;
    freq_t regs_time_freq;
    logic regs_time_freq_write;
    logic regs_time_tod_load;
    tod_t regs_time_tod_load_value;
    logic regs_time_tod_step;
    tod_step_t regs_time_tod_step_value;
    logic regs_time_convert_valid;
    tod_t regs_time_convert_tod;
    logic regs_pon_pattern_write;
    pattern_index_t regs_pon_pattern_index;
    pon_pattern_t regs_pon_pattern;
    lead_t regs_pon_lead;
    logic regs_booker_window_write;
    window_write_t regs_booker_window_write_data;
    logic regs_booker_window_commit;
    window_commit_t regs_booker_window_commit_data;
    logic regs_stats_read_valid;
    counter_read_t regs_stats_read;
    logic regs_stats_watermark_reset;
  } regs_out_t;

  logic      started_q = 1'b0;
  regs_out_t original_out;
  regs_out_t mutant_out;

  // Start in reset, which may come again at any time
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  hfg_regs original (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .apb_psel                      (apb_psel),
      .apb_penable                   (apb_penable),
      .apb_pwrite                    (apb_pwrite),
      .apb_paddr                     (apb_paddr),
      .apb_pwdata                    (apb_pwdata),
      .apb_pstrb                     (apb_pstrb),
      .apb_pprot                     (apb_pprot),
      .apb_prdata                    (original_out.apb_prdata),
      .apb_pready                    (original_out.apb_pready),
      .apb_pslverr                   (original_out.apb_pslverr),
      .irq                           (original_out.irq),
      .regs_config                   (original_out.regs_config),
      .regs_class_flow_write         (original_out.regs_class_flow_write),
      .regs_class_flow_index         (original_out.regs_class_flow_index),
      .regs_class_flow_entry         (original_out.regs_class_flow_entry),
      .regs_time_byte_time           (original_out.regs_time_byte_time),
      .regs_time_byte_time_write     (original_out.regs_time_byte_time_write),
      .regs_time_incr                (original_out.regs_time_incr),
      .regs_time_incr_write          (original_out.regs_time_incr_write),
      .regs_time_freq                (original_out.regs_time_freq),
      .regs_time_freq_write          (original_out.regs_time_freq_write),
      .regs_time_tod_load            (original_out.regs_time_tod_load),
      .regs_time_tod_load_value      (original_out.regs_time_tod_load_value),
      .regs_time_tod_step            (original_out.regs_time_tod_step),
      .regs_time_tod_step_value      (original_out.regs_time_tod_step_value),
      .regs_time_convert_valid       (original_out.regs_time_convert_valid),
      .regs_time_convert_tod         (original_out.regs_time_convert_tod),
      .time_regs_convert_ready       (time_regs_convert_ready),
      .time_regs_convert_valid       (time_regs_convert_valid),
      .time_regs_convert_lt          (time_regs_convert_lt),
      .time_regs_convert_error       (time_regs_convert_error),
      .time_regs_incr                (time_regs_incr),
      .time_regs_busy                (time_regs_busy),
      .time_lt                       (time_lt),
      .time_tod                      (time_tod),
      .time_byte_time                (time_byte_time),
      .regs_pon_pattern_write        (original_out.regs_pon_pattern_write),
      .regs_pon_pattern_index        (original_out.regs_pon_pattern_index),
      .regs_pon_pattern              (original_out.regs_pon_pattern),
      .regs_pon_lead                 (original_out.regs_pon_lead),
      .pon_regs_pattern_ready        (pon_regs_pattern_ready),
      .pon_regs_commit_refused       (pon_regs_commit_refused),
      .pon_regs_active               (pon_regs_active),
      .regs_booker_window_write      (original_out.regs_booker_window_write),
      .regs_booker_window_write_data (original_out.regs_booker_window_write_data),
      .regs_booker_window_commit     (original_out.regs_booker_window_commit),
      .regs_booker_window_commit_data(original_out.regs_booker_window_commit_data),
      .booker_regs_window_pending    (booker_regs_window_pending),
      .regs_stats_read_valid         (original_out.regs_stats_read_valid),
      .regs_stats_read               (original_out.regs_stats_read),
      .stats_regs_read_valid         (stats_regs_read_valid),
      .stats_regs_read_data          (stats_regs_read_data),
      .regs_stats_watermark_reset    (original_out.regs_stats_watermark_reset),
      .stats_regs_free_cells         (stats_regs_free_cells),
      .stats_regs_free_low           (stats_regs_free_low),
      .stats_regs_error              (stats_regs_error)
  );

  hfg_regs_mutant mutant (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .apb_psel                      (apb_psel),
      .apb_penable                   (apb_penable),
      .apb_pwrite                    (apb_pwrite),
      .apb_paddr                     (apb_paddr),
      .apb_pwdata                    (apb_pwdata),
      .apb_pstrb                     (apb_pstrb),
      .apb_pprot                     (apb_pprot),
      .apb_prdata                    (mutant_out.apb_prdata),
      .apb_pready                    (mutant_out.apb_pready),
      .apb_pslverr                   (mutant_out.apb_pslverr),
      .irq                           (mutant_out.irq),
      .regs_config                   (mutant_out.regs_config),
      .regs_class_flow_write         (mutant_out.regs_class_flow_write),
      .regs_class_flow_index         (mutant_out.regs_class_flow_index),
      .regs_class_flow_entry         (mutant_out.regs_class_flow_entry),
      .regs_time_byte_time           (mutant_out.regs_time_byte_time),
      .regs_time_byte_time_write     (mutant_out.regs_time_byte_time_write),
      .regs_time_incr                (mutant_out.regs_time_incr),
      .regs_time_incr_write          (mutant_out.regs_time_incr_write),
      .regs_time_freq                (mutant_out.regs_time_freq),
      .regs_time_freq_write          (mutant_out.regs_time_freq_write),
      .regs_time_tod_load            (mutant_out.regs_time_tod_load),
      .regs_time_tod_load_value      (mutant_out.regs_time_tod_load_value),
      .regs_time_tod_step            (mutant_out.regs_time_tod_step),
      .regs_time_tod_step_value      (mutant_out.regs_time_tod_step_value),
      .regs_time_convert_valid       (mutant_out.regs_time_convert_valid),
      .regs_time_convert_tod         (mutant_out.regs_time_convert_tod),
      .time_regs_convert_ready       (time_regs_convert_ready),
      .time_regs_convert_valid       (time_regs_convert_valid),
      .time_regs_convert_lt          (time_regs_convert_lt),
      .time_regs_convert_error       (time_regs_convert_error),
      .time_regs_incr                (time_regs_incr),
      .time_regs_busy                (time_regs_busy),
      .time_lt                       (time_lt),
      .time_tod                      (time_tod),
      .time_byte_time                (time_byte_time),
      .regs_pon_pattern_write        (mutant_out.regs_pon_pattern_write),
      .regs_pon_pattern_index        (mutant_out.regs_pon_pattern_index),
      .regs_pon_pattern              (mutant_out.regs_pon_pattern),
      .regs_pon_lead                 (mutant_out.regs_pon_lead),
      .pon_regs_pattern_ready        (pon_regs_pattern_ready),
      .pon_regs_commit_refused       (pon_regs_commit_refused),
      .pon_regs_active               (pon_regs_active),
      .regs_booker_window_write      (mutant_out.regs_booker_window_write),
      .regs_booker_window_write_data (mutant_out.regs_booker_window_write_data),
      .regs_booker_window_commit     (mutant_out.regs_booker_window_commit),
      .regs_booker_window_commit_data(mutant_out.regs_booker_window_commit_data),
      .booker_regs_window_pending    (booker_regs_window_pending),
      .regs_stats_read_valid         (mutant_out.regs_stats_read_valid),
      .regs_stats_read               (mutant_out.regs_stats_read),
      .stats_regs_read_valid         (stats_regs_read_valid),
      .stats_regs_read_data          (stats_regs_read_data),
      .regs_stats_watermark_reset    (mutant_out.regs_stats_watermark_reset),
      .stats_regs_free_cells         (stats_regs_free_cells),
      .stats_regs_free_low           (stats_regs_free_low),
      .stats_regs_error              (stats_regs_error)
  );

  // Every output equal
  always_comb begin
    if (started_q) begin
      assert (original_out == mutant_out);
    end
  end

`ifndef OUTPUTS_ONLY
  // Every register equal, except the window status copy in reset and in the cycle after it.
  // These make the induction step hold from any state, which the outputs alone would not.
  // A planted-fault run leaves them out, so that its counterexample shows on the outputs.
  logic reset_q;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  always_comb begin
    if (started_q) begin
      assert (original.busy_q == mutant.busy_q);
      assert (original.byte_time_shadow_q == mutant.byte_time_shadow_q);
      assert (original.byte_time_write_q == mutant.byte_time_write_q);
      assert (original.class_table_q == mutant.class_table_q);
      assert (original.counter_wait_q == mutant.counter_wait_q);
      assert (original.ct_latency_q == mutant.ct_latency_q);
      assert (original.decode_q == mutant.decode_q);
      assert (original.decode_valid_q == mutant.decode_valid_q);
      assert (original.egress_latency_q == mutant.egress_latency_q);
      assert (original.error_enable_q == mutant.error_enable_q);
      assert (original.error_status_q == mutant.error_status_q);
      assert (original.flow_entry_q == mutant.flow_entry_q);
      assert (original.flow_gap_q == mutant.flow_gap_q);
      assert (original.flow_index_q == mutant.flow_index_q);
      assert (original.flow_write_q == mutant.flow_write_q);
      assert (original.guard_band_q == mutant.guard_band_q);
      assert (original.hold_q == mutant.hold_q);
      assert (original.ingress_latency_q == mutant.ingress_latency_q);
      assert (original.irq_q == mutant.irq_q);
      assert (original.min_latency_q == mutant.min_latency_q);
      assert (original.port_byte_time_q == mutant.port_byte_time_q);
      assert (original.port_enable_q == mutant.port_enable_q);
      assert (original.port_overhead_q == mutant.port_overhead_q);
      assert (original.protected_reserve_q == mutant.protected_reserve_q);
      assert (original.ptp_margin_q == mutant.ptp_margin_q);
      assert (original.rdata_q == mutant.rdata_q);
      assert (original.ready_q == mutant.ready_q);
      assert (original.request_address_q == mutant.request_address_q);
      assert (original.request_strb_q == mutant.request_strb_q);
      assert (original.request_valid_q == mutant.request_valid_q);
      assert (original.request_wdata_q == mutant.request_wdata_q);
      assert (original.request_write_q == mutant.request_write_q);
      assert (original.scratch_q == mutant.scratch_q);
      assert (original.sf_latency_q == mutant.sf_latency_q);
      assert (original.slverr_q == mutant.slverr_q);
      assert (original.stats_read_q == mutant.stats_read_q);
      assert (original.stats_read_valid_q == mutant.stats_read_valid_q);
      assert (original.watermark_reset_q == mutant.watermark_reset_q);

      assert (original.u_time.conv_done_q == mutant.u_time.conv_done_q);
      assert (original.u_time.conv_error_q == mutant.u_time.conv_error_q);
      assert (original.u_time.conv_flight_q == mutant.u_time.conv_flight_q);
      assert (original.u_time.conv_lt_q == mutant.u_time.conv_lt_q);
      assert (original.u_time.conv_pending_q == mutant.u_time.conv_pending_q);
      assert (original.u_time.conv_tod_q == mutant.u_time.conv_tod_q);
      assert (original.u_time.freq_q == mutant.u_time.freq_q);
      assert (original.u_time.freq_write_q == mutant.u_time.freq_write_q);
      assert (original.u_time.incr_frac_shadow_q == mutant.u_time.incr_frac_shadow_q);
      assert (original.u_time.incr_q == mutant.u_time.incr_q);
      assert (original.u_time.incr_write_q == mutant.u_time.incr_write_q);
      assert (original.u_time.snap_lt_q == mutant.u_time.snap_lt_q);
      assert (original.u_time.snap_tod_q == mutant.u_time.snap_tod_q);
      assert (original.u_time.tod_load_pulse_q == mutant.u_time.tod_load_pulse_q);
      assert (original.u_time.tod_load_q == mutant.u_time.tod_load_q);
      assert (original.u_time.tod_step_pulse_q == mutant.u_time.tod_step_pulse_q);
      assert (original.u_time.tod_step_q == mutant.u_time.tod_step_q);

      assert (original.u_pon.index_q == mutant.u_pon.index_q);
      assert (original.u_pon.lead_q == mutant.u_pon.lead_q);
      assert (original.u_pon.pattern_q == mutant.u_pon.pattern_q);

      assert (original.u_window.base_q == mutant.u_window.base_q);
      assert (original.u_window.base_tod_q == mutant.u_window.base_tod_q);
      assert (original.u_window.commit_pulse_q == mutant.u_window.commit_pulse_q);
      assert (original.u_window.count_q == mutant.u_window.count_q);
      assert (original.u_window.cycle_time_q == mutant.u_window.cycle_time_q);
      assert (original.u_window.entry_q == mutant.u_window.entry_q);
      assert (original.u_window.index_q == mutant.u_window.index_q);
      assert (original.u_window.port_q == mutant.u_window.port_q);
      assert (original.u_window.range_error_q == mutant.u_window.range_error_q);
      assert (original.u_window.state_q == mutant.u_window.state_q);
      assert (original.u_window.write_pulse_q == mutant.u_window.write_pulse_q);
      if (rst_n && !reset_q) begin
        assert (original.u_window.pending_q == mutant.u_window.pending_q);
      end

      // No access reaches the window in the cycle after reset
      if (reset_q) begin
        assert (!original.request_write_q && !original.decode_valid_q && !original.hold_q);
        assert (original.decode_q.id == REG_NONE);
      end
    end
  end
`endif

endmodule
