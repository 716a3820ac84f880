// Two-port RAM wrapper, one read and one write
module hfg_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 write_enable,
    input  logic [ADDRESS_W-1:0] write_address,
    input  logic [    WIDTH-1:0] write_data,
    input  logic                 read_enable,
    input  logic [ADDRESS_W-1:0] read_address,
    output logic [    WIDTH-1:0] read_data
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_word;
    logic [WIDTH-1:0] read_data_q;

    // Read zeros past the last row, so the read never passes the array
    if (DEPTH == 2 ** ADDRESS_W) begin : g_full
      assign read_word = memory[read_address];
    end else begin : g_partial
      assign read_word = (int'(read_address) < DEPTH) ? memory[read_address] : '0;
    end

    // Write port
    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    // Registered read
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data_q <= read_word;
      end
    end

    assign read_data = read_data_q;

  end else begin : g_macros

    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDRESS_W = 7;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDRESS_W-1:0] macro_write_address;
    logic [MACRO_ADDRESS_W-1:0] macro_read_address;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROWS-1:0] row_write_enable;
    logic [ROWS-1:0] row_read_enable;
    logic [COLUMNS*MACRO_WIDTH-1:0] write_data_padded;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_read_data[2**ROW_W];
    logic [COLUMNS*MACRO_WIDTH-1:0] read_data_padded;
    logic [ROW_W-1:0] read_row_q;

    // Split the addresses
    if (ROWS > 1) begin : g_rows
      assign macro_write_address = write_address[MACRO_ADDRESS_W-1:0];
      assign macro_read_address = read_address[MACRO_ADDRESS_W-1:0];
      assign write_row = ROW_W'(write_address >> MACRO_ADDRESS_W);
      assign read_row = ROW_W'(read_address >> MACRO_ADDRESS_W);
    end else begin : g_one_row
      always_comb begin
        macro_write_address = '0;
        macro_write_address[ADDRESS_W-1:0] = write_address;
        macro_read_address = '0;
        macro_read_address[ADDRESS_W-1:0] = read_address;
      end
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_comb begin
      for (int unsigned index = 0; index < ROWS; index++) begin
        row_write_enable[index] = write_enable && (write_row == ROW_W'(index));
        row_read_enable[index]  = read_enable && (read_row == ROW_W'(index));
      end
    end

    always_comb begin
      write_data_padded = '0;
      write_data_padded[WIDTH-1:0] = write_data;
    end

    // Tile in depth and width
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int unsigned LSB = column * MACRO_WIDTH;

        fakeregfile_128x64 macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_read_enable[row_index]),
            .raddr_in (macro_read_address),
            .rdata_out(row_read_data[row_index][LSB+:MACRO_WIDTH]),
            .wen_in   (row_write_enable[row_index]),
            .waddr_in (macro_write_address),
            .wdata_in (write_data_padded[LSB+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    // Read zeros from rows past the last, so the select never passes the array
    for (genvar row_index = ROWS; row_index < 2 ** ROW_W; row_index++) begin : g_unused_row
      assign row_read_data[row_index] = '0;
    end

    // Remember the row being read. The select is on the data path and read data
    // is undefined until the first read, so it takes no reset.
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    assign read_data_padded = row_read_data[read_row_q];
    assign read_data = read_data_padded[WIDTH-1:0];

  end

endmodule
