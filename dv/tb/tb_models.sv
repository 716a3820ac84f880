// Model checks without the block
module tb_models;
  timeunit 1ns;
  timeprecision 1fs;

  import hfg_pkg::*;
  import tb_pkg::*;

  localparam int unsigned LIBRARY_WORDS = 1 << 18;
  localparam int unsigned LOOP_DELAY = 6;

  logic clk = 1'b0;

  // Clock at 425 MHz
  always #1.1765 clk = ~clk;

  tb_sys_if sys (.clk(clk));
  tb_apb_if apb (.clk(clk));

  // Stand-in time base: LT from zero in the second cycle after rst_n rises
  logic [1:0] reset_sync;
  lt_t        lt;
  always @(posedge clk or negedge sys.rst_n) begin
    if (!sys.rst_n) begin
      reset_sync <= '0;
      lt <= '0;
    end else begin
      reset_sync <= {reset_sync[0], 1'b1};
      if (reset_sync[1]) lt <= lt + lt_t'(64'h2_5A5A_5A5A);
    end
  end
  assign sys.mac_lt = lt_to_ts(lt);

  // Each RX port loops back to its TX port through a delay line and a queue
  for (genvar p = 0; p < NUM_PORTS; p++) begin : port
    tb_rx_if rx (.clk(clk));
    tb_tx_if tx (.clk(clk));
    typedef struct packed {
      logic [63:0] data;
      logic [7:0]  keep;
      logic        last;
    } loop_beat_t;
    localparam int unsigned QUEUE_DEPTH = 4096;
    loop_beat_t delay_line[LOOP_DELAY];
    logic       delay_valid[LOOP_DELAY];
    loop_beat_t queue[QUEUE_DEPTH];
    int         head;
    int         count;
    loop_beat_t front;
    logic       taken;

    assign rx.tready = reset_sync[1];
    assign rx.mac_lt = sys.mac_lt;

    // Work on the falling edge, so the models see stable values at the rising edge
    always @(negedge clk) begin
      if (taken) begin
        head  = (head + 1) % QUEUE_DEPTH;
        count = count - 1;
      end
      if (delay_valid[LOOP_DELAY-1]) begin
        queue[(head+count)%QUEUE_DEPTH] = delay_line[LOOP_DELAY-1];
        count = count + 1;
      end
      for (int i = LOOP_DELAY - 1; i > 0; i--) begin
        delay_valid[i] = delay_valid[i-1];
        delay_line[i]  = delay_line[i-1];
      end
      delay_valid[0] = rx.tvalid && rx.tready;
      delay_line[0]  = '{rx.tdata, rx.tkeep, rx.tlast};
      if (!sys.rst_n) begin
        head  = 0;
        count = 0;
        foreach (delay_valid[i]) delay_valid[i] = 1'b0;
      end
      front = queue[head];
      taken = count != 0 && tx.tready;
    end
    assign tx.tvalid = count != 0;
    assign tx.tdata  = count != 0 ? front.data : '0;
    assign tx.tkeep  = count != 0 ? front.keep : '0;
    assign tx.tlast  = count != 0 ? front.last : 1'b0;

    initial begin
      tb_pkg::rx_vifs[p] = rx;
      tb_pkg::tx_vifs[p] = tx;
    end
  end

  // Frame templates
  logic [63:0] library_words[LIBRARY_WORDS];
  bit   [63:0] library_queue[$];

  task automatic load_library(string path);
    int at = 0;
    foreach (library_words[i]) library_words[i] = '0;
    $readmemh(path, library_words);
    while (at < LIBRARY_WORDS && library_words[at][63:56] == 8'hF5)
      at += 1 + (int'(library_words[at][15:0]) + 7) / 8;
    for (int i = 0; i < at; i++) library_queue.push_back(library_words[i]);
  endtask

  // Start rst_n high, so the reset that the environment asserts at once is an edge
  initial begin
    sys.rst_n = 1'b1;
    apb.pready = 1'b0;
  end

  initial begin
    tb_env       env;
    tb_selftests tests;
    string       test_name;
    string       frames_file;

    #0.001;
    test_name = "model_selftest";
    frames_file = "dv/tests/cases/frames.hex";
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("FRAMES_FILE=%s", frames_file));
    load_library(frames_file);
    env = new(sys, apb);
    env.catalog.add(library_queue);
    env.catalog.self_check();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.attach_rx(p, tb_pkg::rx_vifs[p]);
      env.attach_tx(p, tb_pkg::tx_vifs[p]);
    end
    tests = new(env, LOOP_DELAY);
    tests.run(test_name);
  end
endmodule
