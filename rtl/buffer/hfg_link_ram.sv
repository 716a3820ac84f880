// Frame link RAM and its arbiter
module hfg_link_ram
  import hfg_pkg::*, hfg_build_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic  [NUM_PORTS-1:0] writer_link_valid,
    input  cell_t [NUM_PORTS-1:0] writer_link_cell,
    input  cell_t [NUM_PORTS-1:0] writer_link_next,
    output logic  [NUM_PORTS-1:0] link_writer_ready,
    input  logic  [NUM_PORTS-1:0] reader_link_valid,
    input  cell_t [NUM_PORTS-1:0] reader_link_cell,
    output logic  [NUM_PORTS-1:0] link_reader_ready,
    output logic  [NUM_PORTS-1:0] link_reader_valid,
    output cell_t [NUM_PORTS-1:0] link_reader_next,
    input  logic                  walker_link_valid,
    input  cell_t                 walker_link_cell,
    input  logic  [    TAG_W-1:0] walker_link_tag,
    output logic                  link_walker_ready,
    output logic                  link_walker_valid,
    output cell_t                 link_walker_next,
    output logic  [    TAG_W-1:0] link_walker_tag
);

  localparam int unsigned REQUESTS = 2 * NUM_PORTS;
  localparam int unsigned REQUEST_W = $clog2(REQUESTS);

  logic [REQUESTS-1:0] request;
  logic [REQUESTS-1:0] grant;
  logic grant_valid;
  logic [REQUEST_W-1:0] unused_grant_index;
  logic walker_grant;

  // Share the port between writers and readers, the walker takes idle cycles
  assign request = {reader_link_valid, writer_link_valid};

  hfg_round_robin #(
      .COUNT(REQUESTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (1'b1),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(unused_grant_index)
  );

  assign walker_grant = walker_link_valid && !grant_valid;
  assign link_writer_ready = grant[NUM_PORTS-1:0];
  assign link_reader_ready = grant[REQUESTS-1:NUM_PORTS];
  assign link_walker_ready = walker_grant;

  // Register the winning command
  logic command_valid_q;
  logic command_write_q;
  logic command_walker_q;
  port_t command_port_q;
  cell_t command_cell_q;
  cell_t command_next_q;
  logic [TAG_W-1:0] command_tag_q;
  logic granted_write;
  port_t granted_port;
  cell_t granted_cell;
  cell_t granted_next;

  always_comb begin
    granted_write = 1'b0;
    granted_port  = '0;
    granted_cell  = walker_link_cell;
    granted_next  = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (grant[port]) begin
        granted_write = 1'b1;
        granted_port  = port_t'(port);
        granted_cell  = writer_link_cell[port];
        granted_next  = writer_link_next[port];
      end
      if (grant[NUM_PORTS+port]) begin
        granted_port = port_t'(port);
        granted_cell = reader_link_cell[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid_q <= 1'b0;
    end else begin
      command_valid_q <= grant_valid || walker_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid || walker_grant) begin
      command_write_q  <= granted_write;
      command_walker_q <= !grant_valid;
      command_port_q   <= granted_port;
      command_cell_q   <= granted_cell;
      command_next_q   <= granted_next;
      command_tag_q    <= walker_link_tag;
    end
  end

  // Link RAM
  cell_t read_data;

  hfg_ram_sp #(
      .WIDTH(CELL_W),
      .DEPTH(NUM_CELLS)
  ) u_ram (
      .clk         (clk),
      .enable      (command_valid_q),
      .write_enable(command_write_q),
      .address     (command_cell_q),
      .write_data  (command_next_q),
      .read_data   (read_data)
  );

  // Follow reads to their data
  logic read_valid_q;
  logic read_walker_q;
  port_t read_port_q;
  logic [TAG_W-1:0] read_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= command_valid_q && !command_write_q;
    end
  end

  always_ff @(posedge clk) begin
    if (command_valid_q && !command_write_q) begin
      read_walker_q <= command_walker_q;
      read_port_q   <= command_port_q;
      read_tag_q    <= command_tag_q;
    end
  end

  // Return data in request order
  logic [NUM_PORTS-1:0] reader_valid_q;
  logic walker_valid_q;
  cell_t next_q;
  logic [TAG_W-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_valid_q <= '0;
      walker_valid_q <= 1'b0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        reader_valid_q[port] <= read_valid_q && !read_walker_q && (32'(read_port_q) == port);
      end
      walker_valid_q <= read_valid_q && read_walker_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      next_q <= read_data;
      tag_q  <= read_tag_q;
    end
  end

  assign link_reader_valid = reader_valid_q;
  assign link_reader_next  = {NUM_PORTS{next_q}};
  assign link_walker_valid = walker_valid_q;
  assign link_walker_next  = next_q;
  assign link_walker_tag   = tag_q;

endmodule
