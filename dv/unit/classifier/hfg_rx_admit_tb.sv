// RX admission unit test
module hfg_rx_admit_tb;
  import hfg_pkg::*;

  localparam int unsigned FRAME_LIMIT = 8;
  localparam int unsigned HOLD_CYCLES = 8 * NUM_PORTS + 8;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_CYCLE = 20000;

  logic                 clk;
  logic                 rst_n;
  logic [NUM_PORTS-1:0] rx_admit_valid;
  logic [NUM_PORTS-1:0] rx_admit_last;
  logic [NUM_PORTS-1:0] rx_admit_fcs_error;
  logic [NUM_PORTS-1:0] class_admit_runt;
  logic [NUM_PORTS-1:0] mode_admit_context_free;
  logic [NUM_PORTS-1:0] admit_rx_ready;
  logic [NUM_PORTS-1:0] admit_class_rx_valid;
  logic [NUM_PORTS-1:0] admit_core_valid;
  logic [NUM_PORTS-1:0] admit_core_fcs_error;
  logic [NUM_PORTS-1:0] admit_class_drop;

  hfg_rx_admit #(
      .FRAME_LIMIT(FRAME_LIMIT)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rx_admit_valid         (rx_admit_valid),
      .rx_admit_last          (rx_admit_last),
      .rx_admit_fcs_error     (rx_admit_fcs_error),
      .class_admit_runt       (class_admit_runt),
      .mode_admit_context_free(mode_admit_context_free),
      .admit_rx_ready         (admit_rx_ready),
      .admit_class_rx_valid   (admit_class_rx_valid),
      .admit_core_valid       (admit_core_valid),
      .admit_core_fcs_error   (admit_core_fcs_error),
      .admit_class_drop       (admit_class_drop)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Model of one port: the RX frame in progress and the cycles in which admitted frames leave
  int errors;
  int cycle;
  int leave_at      [NUM_PORTS] [$];
  int open_frame    [NUM_PORTS];
  int beats_left    [NUM_PORTS];
  int idle_left     [NUM_PORTS];
  bit in_frame      [NUM_PORTS];
  bit admitted      [NUM_PORTS];
  bit runt          [NUM_PORTS];
  bit runt_next     [NUM_PORTS];
  bit refused_last  [NUM_PORTS];
  int free_at       [NUM_PORTS] [$];
  int credit_at     [NUM_PORTS] [$];
  int admits;
  int refusals;
  int runts;
  int late;
  int late_admits;
  int heavy;
  int reset_beats;
  int masked_errors;

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
    if (errors > 20) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  // Drive a random FCS error flag on every port
  task automatic drive_fcs_error();
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_admit_fcs_error[port] = $urandom_range(0, 3) == 0;
    end
  endtask

  // Check the FCS error flag that every port passes on
  function automatic void check_fcs_error(int port);
    if (admit_core_fcs_error[port] != (rx_admit_fcs_error[port] && rx_admit_last[port])) begin
      fail($sformatf(
           "port %0d FCS error %0b with flag %0b and last %0b",
           port,
           admit_core_fcs_error[port],
           rx_admit_fcs_error[port],
           rx_admit_last[port]
           ));
    end
    if (rx_admit_fcs_error[port] && !rx_admit_last[port]) masked_errors++;
  endfunction

  // Offer beats in reset and check that none is taken
  task automatic check_in_reset();
    drive_fcs_error();
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_admit_valid[port] = $urandom_range(0, 1);
      rx_admit_last[port]  = $urandom_range(0, 1);
      if (rx_admit_valid[port]) reset_beats++;
    end
    #100ps;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (admit_rx_ready[port] || admit_class_rx_valid[port] || admit_core_valid[port]) begin
        fail($sformatf(
             "port %0d in reset: ready %0b, accepted %0b, admitted %0b",
             port,
             admit_rx_ready[port],
             admit_class_rx_valid[port],
             admit_core_valid[port]
             ));
      end
      check_fcs_error(port);
    end
  endtask

  // Forget every frame, as a reset does
  function automatic void clear_model();
    for (int port = 0; port < NUM_PORTS; port++) begin
      leave_at[port].delete();
      open_frame[port] = 0;
      beats_left[port] = 0;
      idle_left[port] = 0;
      in_frame[port] = 0;
      runt_next[port] = 0;
      refused_last[port] = 0;
      free_at[port].delete();
      credit_at[port].delete();
    end
  endfunction

  // Drive one cycle of every port and check the admission
  task automatic step();
    int last_free;
    int free_cycle;
    drive_fcs_error();
    for (int port = 0; port < NUM_PORTS; port++) begin
      bit valid;
      bit last;
      bit first;
      bit free;
      int flight;

      // Pick the beat of this cycle
      valid = 1'b0;
      last  = 1'b0;
      if (!in_frame[port] && idle_left[port] > 0) begin
        idle_left[port]--;
      end else if (!in_frame[port]) begin
        beats_left[port] = heavy ? $urandom_range(1, 4) : $urandom_range(1, 12);
        runt[port] = beats_left[port] <= 3 && $urandom_range(0, 1);
        valid = 1'b1;
      end else begin
        valid = $urandom_range(0, 9) != 0;
      end
      if (valid) begin
        beats_left[port]--;
        last = beats_left[port] == 0;
        if (last) idle_left[port] = heavy ? 0 : $urandom_range(0, 6);
      end
      first = valid && !in_frame[port];

      // Free contexts the way the mode selector does, some of them long after the credit
      free  = free_at[port].size() > 0 && free_at[port][0] <= cycle;
      if (free) begin
        void'(free_at[port].pop_front());
        void'(credit_at[port].pop_front());
      end
      rx_admit_valid[port] = valid;
      rx_admit_last[port] = last;
      class_admit_runt[port] = runt_next[port];
      mode_admit_context_free[port] = free;
      #100ps;

      // Check the RX handshake and the beat
      if (!admit_rx_ready[port] || admit_class_rx_valid[port] != valid) begin
        fail($sformatf(
             "port %0d out of reset: ready %0b, accepted %0b for valid %0b",
             port,
             admit_rx_ready[port],
             admit_class_rx_valid[port],
             valid
             ));
      end
      check_fcs_error(port);

      // Check against the model
      flight = open_frame[port];
      foreach (leave_at[port][index]) begin
        if (leave_at[port][index] > cycle) flight++;
      end
      if (first && admit_core_valid[port] != (flight < int'(FRAME_LIMIT))) begin
        fail($sformatf(
             "port %0d admitted %0b with %0d frames in flight", port, admit_core_valid[port], flight
             ));
      end
      if (valid && !first && admit_core_valid[port] != admitted[port]) begin
        fail($sformatf("port %0d admission changed inside a frame", port));
      end
      if (!valid && admit_core_valid[port]) begin
        fail($sformatf("port %0d admitted a cycle without a beat", port));
      end
      if (admit_class_drop[port] != refused_last[port]) begin
        fail($sformatf(
             "port %0d drop pulse %0b, expected %0b",
             port,
             admit_class_drop[port],
             refused_last[port]
             ));
      end

      // Advance the model
      while (leave_at[port].size() > 0 && leave_at[port][0] <= cycle) begin
        void'(leave_at[port].pop_front());
      end
      runt_next[port] = 0;
      refused_last[port] = first && !admit_core_valid[port];
      if (first) begin
        admitted[port] = admit_core_valid[port];
        if (admitted[port]) begin
          open_frame[port] = 1;
          admits++;
          if (credit_at[port].size() > 0 && credit_at[port][0] < cycle) late_admits++;
        end else begin
          refusals++;
        end
      end
      if (valid) in_frame[port] = !last;
      if (valid && last && admitted[port]) begin
        open_frame[port] = 0;
        if (runt[port]) begin
          runt_next[port] = 1'b1;
          leave_at[port].push_back(cycle + 2);
          runts++;
        end else begin
          // Free contexts in frame order, at most one per cycle, up to half a hold after the
          // credit in heavy phases
          last_free  = free_at[port].size() > 0 ? free_at[port][$] : cycle;
          free_cycle = cycle + $urandom_range(4, heavy ? HOLD_CYCLES + HOLD_CYCLES / 2 : 30);
          free_cycle = free_cycle > last_free ? free_cycle : last_free + 1;
          free_at[port].push_back(free_cycle);
          credit_at[port].push_back(cycle + HOLD_CYCLES - 1);
          if (free_cycle > cycle + HOLD_CYCLES - 1) late++;

          // Leave after cycle L + H - 1, whenever the context is freed
          leave_at[port].push_back(cycle + HOLD_CYCLES);
        end
      end
    end
  endtask

  initial begin
    errors = 0;
    admits = 0;
    refusals = 0;
    runts = 0;
    late = 0;
    late_admits = 0;
    heavy = 0;
    reset_beats = 0;
    masked_errors = 0;
    cycle = 0;
    rx_admit_valid = '0;
    rx_admit_last = '0;
    drive_fcs_error();
    class_admit_runt = '0;
    mode_admit_context_free = '0;
    clear_model();
    rst_n = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("RX admission test: %0d ports, limit %0d frames", NUM_PORTS, FRAME_LIMIT);

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      heavy = (cycle / 2500) % 2;
      if (cycle == RESET_CYCLE) begin
        $display("[%0d] reset in mid-traffic after %0d admitted, %0d refused", cycle, admits,
                 refusals);
        class_admit_runt = '0;
        mode_admit_context_free = '0;
        rst_n = 1'b0;
        repeat (2) begin
          check_in_reset();
          @(negedge clk);
        end
        rst_n = 1'b1;
        clear_model();
      end
      step();
      if (cycle % 10000 == 9999) begin
        $display(
            "[%0d] %0d admitted, %0d refused, %0d runts, %0d late contexts, %0d admitted behind one",
            cycle, admits, refusals, runts, late, late_admits);
      end
    end

    if (refusals == 0 || admits == 0 || runts == 0 || late == 0 || late_admits == 0) begin
      fail($sformatf(
           "no coverage: %0d admitted, %0d refused, %0d runts, %0d late contexts, %0d admitted behind one",
           admits,
           refusals,
           runts,
           late,
           late_admits
           ));
    end
    if (reset_beats == 0 || masked_errors == 0) begin
      fail($sformatf(
           "no coverage: %0d beats offered in reset, %0d FCS errors off the last beat",
           reset_beats,
           masked_errors
           ));
    end
    $display("%0d beats offered in reset, %0d FCS errors off the last beat masked", reset_beats,
             masked_errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

// Bind the checker with the bound of the design
bind hfg_rx_admit hfg_classifier_admit_checker #(
    .FRAME_LIMIT(FRAME_LIMIT),
    .HOLD_CYCLES(HOLD_CYCLES),
    .LATE_CYCLES(HOLD_CYCLES - 1)
) u_hfg_classifier_admit_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rx_admit_valid         (admit_class_rx_valid),
    .rx_admit_last          (rx_admit_last),
    .class_admit_runt       (class_admit_runt),
    .mode_admit_context_free(mode_admit_context_free),
    .admit_credit           (admit_credit),
    .admit_core_valid       (admit_core_valid),
    .admit_class_drop       (admit_class_drop)
);
