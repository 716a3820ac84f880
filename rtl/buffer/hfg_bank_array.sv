// Bank rotation and chunk banks
module hfg_bank_array
  import hfg_pkg::*, hfg_build_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    output logic                        rotation_phase,
    output bank_t       [NUM_PORTS-1:0] rotation_bank,
    output logic        [NUM_PORTS-1:0] rotation_owned,
    output bank_t       [NUM_PORTS-1:0] rotation_next_bank,
    output logic        [NUM_PORTS-1:0] rotation_next_owned,
    input  logic        [NUM_PORTS-1:0] writer_bank_valid,
    input  cell_t       [NUM_PORTS-1:0] writer_bank_cell,
    input  chunk_data_t [NUM_PORTS-1:0] writer_bank_data,
    input  logic        [NUM_PORTS-1:0] reader_bank_valid,
    input  bank_t       [NUM_PORTS-1:0] reader_bank_bank,
    input  cell_t       [NUM_PORTS-1:0] reader_bank_cell,
    output logic        [NUM_PORTS-1:0] bank_reader_grant,
    output logic        [NUM_PORTS-1:0] bank_reader_valid,
    output chunk_data_t [NUM_PORTS-1:0] bank_reader_data
);

  localparam int unsigned POSITIONS = ROTATION_POSITIONS;
  localparam int unsigned SUM_W = STEP_W + 1;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [NUM_PORTS-1:0] port_mask_t;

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

  // Ports at or above the owner, which come first in the read choice
  function automatic port_mask_t from_owner(input step_t first);
    port_mask_t mask;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      mask[port] = 32'(first) <= port;
    end
    return mask;
  endfunction

  // Lowest set bit
  function automatic port_mask_t lowest(input port_mask_t requests);
    return requests & (~requests + 1'b1);
  endfunction

  logic  phase_q;
  step_t step_q;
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
    end else if (phase_q) begin
      step_q <= step_plus_one;
    end
  end

  assign rotation_phase = phase_q;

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

  // Read priority of the coming step
  // The mask for the next step is registered at the step change, so the read choice starts from
  // flops and never waits for the owner arithmetic.
  port_mask_t [NUM_BANKS-1:0] priority_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        priority_q[bank] <= from_owner(owner(step_t'(bank), '0));
      end
    end else if (phase_q) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        priority_q[bank] <= from_owner(owner(step_t'(bank), step_plus_one));
      end
    end
  end

  // Choose one reader per bank
  // The owner wins its own bank. Any other reader may take a bank whose owner does not read it,
  // in port order from the owner on. A reader asks for one bank per step, so it wins at most one.
  port_mask_t [NUM_BANKS-1:0] read_request;
  port_mask_t [NUM_BANKS-1:0] read_choice;
  logic [NUM_BANKS-1:0] read_valid;
  cell_t [NUM_BANKS-1:0] read_cell;
  port_mask_t read_granted;

  always_comb begin
    read_granted = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      port_mask_t upper;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        read_request[bank][port] = reader_bank_valid[port] &&
            reader_bank_bank[port] == bank_t'(bank);
      end
      upper = read_request[bank] & priority_q[bank];
      read_choice[bank] = (upper != '0) ? lowest(upper) : lowest(read_request[bank]);
      read_valid[bank] = read_request[bank] != '0;
      read_cell[bank] = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        read_cell[bank] = read_cell[bank] | (reader_bank_cell[port] & {CELL_W{read_choice[bank][port]}});
      end
      read_granted = read_granted | read_choice[bank];
    end
  end

  // Tell each reader whether it won, in the write-phase cycle after its request
  logic [NUM_PORTS-1:0] grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else if (phase_q || grant_q != '0) begin
      grant_q <= phase_q ? read_granted : '0;
    end
  end

  assign bank_reader_grant = grant_q;

  // Bank commands, writers on even cycles and readers on odd ones
  logic [NUM_BANKS-1:0] command_valid;
  cell_t [NUM_BANKS-1:0] command_cell;
  chunk_data_t [NUM_BANKS-1:0] command_data;
  logic [NUM_BANKS-1:0] command_valid_q;
  logic [NUM_BANKS-1:0] command_write_q;
  cell_t [NUM_BANKS-1:0] command_cell_q;
  chunk_data_t [NUM_BANKS-1:0] command_data_q;
  port_mask_t [NUM_BANKS-1:0] command_port_q;
  logic [NUM_BANKS-1:0] read_valid_q;
  port_mask_t [NUM_BANKS-1:0] read_port_q;
  chunk_data_t [NUM_BANKS-1:0] bank_data;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      step_t bank_owner;
      bank_owner = owner(step_t'(bank), step_q);
      command_valid[bank] = phase_q && read_valid[bank];
      command_cell[bank] = read_cell[bank];
      command_data[bank] = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (32'(bank_owner) == port) begin
          if (!phase_q) begin
            command_valid[bank] = writer_bank_valid[port];
            command_cell[bank]  = writer_bank_cell[port];
          end
          command_data[bank] = writer_bank_data[port];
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

    always_ff @(posedge clk) begin
      if (command_valid[bank] && phase_q) begin
        command_port_q[bank] <= read_choice[bank];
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

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_read_port
    always_ff @(posedge clk) begin
      if (command_valid_q[bank] && !command_write_q[bank]) begin
        read_port_q[bank] <= command_port_q[bank];
      end
    end
  end

  // Return read data to the reader that won the bank
  logic [NUM_PORTS-1:0] return_valid;
  chunk_data_t [NUM_PORTS-1:0] return_data;
  logic [NUM_PORTS-1:0] return_valid_q;
  chunk_data_t [NUM_PORTS-1:0] return_data_q;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      return_valid[port] = 1'b0;
      return_data[port]  = '0;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        logic selected;
        selected = read_valid_q[bank] && read_port_q[bank][port];
        return_valid[port] = return_valid[port] | selected;
        return_data[port] = return_data[port] | (bank_data[bank] & {CHUNK_W{selected}});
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
