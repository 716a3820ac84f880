// One-port RAM wrapper
module hfg_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 enable,
    input  logic                 write_enable,
    input  logic [ADDRESS_W-1:0] address,
    input  logic [    WIDTH-1:0] write_data,
    output logic [    WIDTH-1:0] read_data
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Macro choices
  localparam int unsigned MACRO_256X256 = 0;
  localparam int unsigned MACRO_64X256 = 1;
  localparam int unsigned MACRO_2048X39 = 2;
  localparam int unsigned MACRO_256X32 = 3;
  localparam int unsigned MACRO_128X64 = 4;
  localparam int unsigned MACRO_COUNT = 5;

  function automatic int unsigned macro_depth(input int unsigned macro);
    case (macro)
      MACRO_256X256: return 256;
      MACRO_64X256:  return 64;
      MACRO_2048X39: return 2048;
      MACRO_256X32:  return 256;
      default:       return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned macro);
    case (macro)
      MACRO_256X256: return 256;
      MACRO_64X256:  return 256;
      MACRO_2048X39: return 39;
      MACRO_256X32:  return 32;
      default:       return 64;
    endcase
  endfunction

  // Footprint in nm^2 from the platform's LEF, grown by the 2 um placement halo on each side
  function automatic longint unsigned macro_footprint(input int unsigned macro);
    case (macro)
      MACRO_256X256: return longint'(33250 + 4000) * (84000 + 4000);
      MACRO_64X256:  return longint'(33250 + 4000) * (46800 + 4000);
      MACRO_2048X39: return longint'(20330 + 4000) * (166600 + 4000);
      MACRO_256X32:  return longint'(8360 + 4000) * (42000 + 4000);
      default:       return longint'(16720 + 4000) * (21600 + 4000);
    endcase
  endfunction

  function automatic longint unsigned macro_cost(input int unsigned macro);
    int unsigned rows;
    int unsigned columns;
    rows = (DEPTH + macro_depth(macro) - 1) / macro_depth(macro);
    columns = (WIDTH + macro_width(macro) - 1) / macro_width(macro);
    return longint'(rows * columns) * macro_footprint(macro);
  endfunction

  // Pick the macro whose tiles take the least placed area
  function automatic int unsigned best_macro();
    int unsigned best;
    best = 0;
    for (int unsigned macro = 1; macro < MACRO_COUNT; macro++) begin
      if (macro_cost(macro) < macro_cost(best)) begin
        best = macro;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_word;
    logic [WIDTH-1:0] read_data_q;

    // Read zeros past the last row, so the read never passes the array
    if (DEPTH == 2 ** ADDRESS_W) begin : g_full
      assign read_word = memory[address];
    end else begin : g_partial
      assign read_word = (int'(address) < DEPTH) ? memory[address] : '0;
    end

    // Write port
    always_ff @(posedge clk) begin
      if (enable && write_enable) begin
        memory[address] <= write_data;
      end
    end

    // Registered read
    always_ff @(posedge clk) begin
      if (enable && !write_enable) begin
        read_data_q <= read_word;
      end
    end

    assign read_data = read_data_q;

  end else begin : g_macros

    localparam int unsigned MACRO = best_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDRESS_W-1:0] macro_address;
    logic [ROW_W-1:0] row;
    logic [ROWS-1:0] row_enable;
    logic [COLUMNS*MACRO_WIDTH-1:0] write_data_padded;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_read_data[2**ROW_W];
    logic [COLUMNS*MACRO_WIDTH-1:0] read_data_padded;
    logic [ROW_W-1:0] read_row_q;

    // Split the address
    if (ROWS > 1) begin : g_rows
      assign macro_address = address[MACRO_ADDRESS_W-1:0];
      assign row = ROW_W'(address >> MACRO_ADDRESS_W);
    end else begin : g_one_row
      always_comb begin
        macro_address = '0;
        macro_address[ADDRESS_W-1:0] = address;
      end
      assign row = '0;
    end

    always_comb begin
      for (int unsigned index = 0; index < ROWS; index++) begin
        row_enable[index] = enable && (row == ROW_W'(index));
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

        if (MACRO == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 macro (
              .clk    (clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (write_data_padded[LSB+:MACRO_WIDTH]),
              .rd_out (row_read_data[row_index][LSB+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 macro (
              .clk    (clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (write_data_padded[LSB+:MACRO_WIDTH]),
              .rd_out (row_read_data[row_index][LSB+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 macro (
              .clk    (clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (write_data_padded[LSB+:MACRO_WIDTH]),
              .rd_out (row_read_data[row_index][LSB+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_256X32) begin : g_256x32
          fakeram7_256x32 macro (
              .clk    (clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (write_data_padded[LSB+:MACRO_WIDTH]),
              .rd_out (row_read_data[row_index][LSB+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 macro (
              .clk    (clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (write_data_padded[LSB+:MACRO_WIDTH]),
              .rd_out (row_read_data[row_index][LSB+:MACRO_WIDTH])
          );
        end
      end
    end

    // Read zeros from rows past the last, so the select never passes the array
    for (genvar row_index = ROWS; row_index < 2 ** ROW_W; row_index++) begin : g_unused_row
      assign row_read_data[row_index] = '0;
    end

    // Remember the row being read. The select is on the data path and read data
    // is undefined until the first read, so it takes no reset.
    always_ff @(posedge clk) begin
      if (enable && !write_enable) begin
        read_row_q <= row;
      end
    end

    assign read_data_padded = row_read_data[read_row_q];
    assign read_data = read_data_padded[WIDTH-1:0];

  end

endmodule
