// Bank rotation and chunk banks
module hfg_bank_array
  import hfg_pkg::*, hfg_build_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    output logic                        rotation_phase,
    output step_t                       rotation_step,
    output bank_t       [NUM_PORTS-1:0] rotation_bank,
    output logic        [NUM_PORTS-1:0] rotation_owned,
    output bank_t       [NUM_PORTS-1:0] rotation_next_bank,
    output logic        [NUM_PORTS-1:0] rotation_next_owned,
    input  logic        [NUM_PORTS-1:0] writer_bank_valid,
    input  cell_t       [NUM_PORTS-1:0] writer_bank_cell,
    input  chunk_data_t [NUM_PORTS-1:0] writer_bank_data,
    input  logic        [NUM_PORTS-1:0] reader_bank_valid,
    input  cell_t       [NUM_PORTS-1:0] reader_bank_cell,
    output logic        [NUM_PORTS-1:0] bank_reader_valid,
    output chunk_data_t [NUM_PORTS-1:0] bank_reader_data
);

  localparam int unsigned POSITIONS = ROTATION_POSITIONS;
  localparam int unsigned SUM_W = STEP_W + 1;

  typedef logic [SUM_W-1:0] sum_t;

  // Position of a port in a step, (port + step) mod POSITIONS
  function automatic step_t position(input step_t port, input step_t step);
    sum_t sum;
    sum = sum_t'(port) + sum_t'(step);
    if (sum >= sum_t'(POSITIONS)) begin
      sum = sum - sum_t'(POSITIONS);
    end
    return step_t'(sum);
  endfunction

  // Port owning a bank in a step, (bank - step) mod POSITIONS
  function automatic step_t owner(input step_t bank, input step_t step);
    sum_t sum;
    sum = sum_t'(bank) + sum_t'(POSITIONS) - sum_t'(step);
    if (sum >= sum_t'(POSITIONS)) begin
      sum = sum - sum_t'(POSITIONS);
    end
    return step_t'(sum);
  endfunction

  logic  phase_q;
  step_t step_q;
  step_t previous_step_q;
  step_t step_plus_one;

  // Advance the rotation
  assign step_plus_one = (32'(step_q) == POSITIONS - 1) ? '0 : step_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
      previous_step_q <= '0;
    end else if (phase_q) begin
      step_q <= step_plus_one;
      previous_step_q <= step_q;
    end
  end

  assign rotation_phase = phase_q;
  assign rotation_step  = step_q;

  // Publish each port's bank
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      step_t current;
      step_t next;
      current = position(step_t'(port), step_q);
      next = position(step_t'(port), step_plus_one);
      rotation_bank[port] = bank_t'(current);
      rotation_owned[port] = 32'(current) < NUM_BANKS;
      rotation_next_bank[port] = bank_t'(next);
      rotation_next_owned[port] = 32'(next) < NUM_BANKS;
    end
  end

  // Bank commands
  logic [NUM_BANKS-1:0] command_valid;
  cell_t [NUM_BANKS-1:0] command_cell;
  chunk_data_t [NUM_BANKS-1:0] command_data;
  logic [NUM_BANKS-1:0] command_valid_q;
  logic [NUM_BANKS-1:0] command_write_q;
  cell_t [NUM_BANKS-1:0] command_cell_q;
  chunk_data_t [NUM_BANKS-1:0] command_data_q;
  logic [NUM_BANKS-1:0] read_valid_q;
  chunk_data_t [NUM_BANKS-1:0] bank_data;

  // Select the owner of each bank, writers on even cycles and readers on odd ones
  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      step_t bank_owner;
      bank_owner = owner(step_t'(bank), step_q);
      command_valid[bank] = 1'b0;
      command_cell[bank] = '0;
      command_data[bank] = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (32'(bank_owner) == port) begin
          command_valid[bank] = phase_q ? reader_bank_valid[port] : writer_bank_valid[port];
          command_cell[bank]  = phase_q ? reader_bank_cell[port] : writer_bank_cell[port];
          command_data[bank]  = writer_bank_data[port];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid_q <= '0;
      command_write_q <= '0;
    end else begin
      command_valid_q <= command_valid;
      command_write_q <= {NUM_BANKS{!phase_q}};
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_command
    always_ff @(posedge clk) begin
      if (command_valid[bank]) begin
        command_cell_q[bank] <= command_cell[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (command_valid[bank] && !phase_q) begin
        command_data_q[bank] <= command_data[bank];
      end
    end
  end

  // Banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    hfg_ram_sp #(
        .WIDTH(CHUNK_W),
        .DEPTH(NUM_CELLS)
    ) u_ram (
        .clk         (clk),
        .enable      (command_valid_q[bank]),
        .write_enable(command_write_q[bank]),
        .address     (command_cell_q[bank]),
        .write_data  (command_data_q[bank]),
        .read_data   (bank_data[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= command_valid_q & ~command_write_q;
    end
  end

  // Return read data to the port that asked in the previous step
  logic [NUM_PORTS-1:0] return_valid;
  chunk_data_t [NUM_PORTS-1:0] return_data;
  logic [NUM_PORTS-1:0] return_valid_q;
  chunk_data_t [NUM_PORTS-1:0] return_data_q;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      step_t source;
      source = position(step_t'(port), previous_step_q);
      return_valid[port] = 1'b0;
      return_data[port] = '0;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (32'(source) == bank) begin
          return_valid[port] = read_valid_q[bank];
          return_data[port]  = bank_data[bank];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= return_valid;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_return
    always_ff @(posedge clk) begin
      if (return_valid[port]) begin
        return_data_q[port] <= return_data[port];
      end
    end
  end

  assign bank_reader_valid = return_valid_q;
  assign bank_reader_data  = return_data_q;

endmodule
