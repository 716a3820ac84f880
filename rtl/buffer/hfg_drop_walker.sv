// Drop walker
module hfg_drop_walker
  import hfg_pkg::*;
#(
    parameter  int unsigned SLOTS   = 4,
    parameter  int unsigned CELLS_W = 7,
    localparam int unsigned TAG_W   = $clog2(SLOTS)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     mode_walker_valid,
    input  release_req_t             mode_walker_release,
    output logic                     walker_mode_ready,
    input  logic                     booker_walker_valid,
    input  release_req_t             booker_walker_release,
    output logic                     walker_booker_ready,
    output logic                     walker_link_valid,
    output cell_t                    walker_link_cell,
    output logic         [TAG_W-1:0] walker_link_tag,
    input  logic                     link_walker_ready,
    input  logic                     link_walker_valid,
    input  cell_t                    link_walker_next,
    input  logic         [TAG_W-1:0] link_walker_tag,
    output logic                     walker_free_valid,
    output cell_t                    walker_free_cell,
    input  logic                     free_walker_ready
);

  localparam int unsigned SOURCES = 2;
  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);

  typedef logic [CELLS_W-1:0] cells_t;

  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_LOOKUP,
    SLOT_WAIT,
    SLOT_RELEASE
  } slot_state_e;

  // Cells of a frame list from its byte length, at least one
  function automatic cells_t length_cells(input frame_len_t length);
    logic [FRAME_LEN_W:0] rounded;
    rounded = {1'b0, length} + (FRAME_LEN_W + 1)'(CELL_BYTES - 1);
    if (length == '0) begin
      return cells_t'(1);
    end
    return cells_t'(rounded >> CELL_SHIFT);
  endfunction

  slot_state_e [SLOTS-1:0] state_q;
  cell_t [SLOTS-1:0] cell_q;
  cell_t [SLOTS-1:0] next_q;
  cells_t [SLOTS-1:0] remaining_q;

  // Pick a request, round-robin between the mode selector and the booker
  logic [SOURCES-1:0] source_request;
  logic [SOURCES-1:0] source_grant;
  logic source_any;
  logic unused_source_index;
  logic [SLOTS-1:0] idle;
  logic slot_free;
  logic [TAG_W-1:0] free_slot;
  logic accept;
  cell_t accept_head;
  cells_t accept_cells;

  assign source_request = {booker_walker_valid, mode_walker_valid};

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      idle[slot] = state_q[slot] == SLOT_IDLE;
    end
    free_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (idle[slot]) begin
        free_slot = TAG_W'(slot);
      end
    end
  end

  assign slot_free = |idle;

  hfg_round_robin #(
      .COUNT(SOURCES)
  ) u_source (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (slot_free),
      .grant      (source_grant),
      .grant_valid(source_any),
      .grant_index(unused_source_index)
  );

  assign accept = source_any && slot_free;
  assign walker_mode_ready = slot_free && source_grant[0];
  assign walker_booker_ready = slot_free && source_grant[1];

  always_comb begin
    accept_head  = booker_walker_release.head_cell;
    accept_cells = length_cells(booker_walker_release.length);
    if (source_grant[0]) begin
      accept_head  = mode_walker_release.head_cell;
      accept_cells = length_cells(mode_walker_release.length);
    end
  end

  // Link reads, one per cycle over the slots that need one
  logic [SLOTS-1:0] lookup;
  logic [SLOTS-1:0] lookup_grant;
  logic lookup_any;
  logic [TAG_W-1:0] lookup_index;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      lookup[slot] = state_q[slot] == SLOT_LOOKUP;
    end
  end

  hfg_round_robin #(
      .COUNT(SLOTS)
  ) u_lookup (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lookup),
      .advance    (link_walker_ready),
      .grant      (lookup_grant),
      .grant_valid(lookup_any),
      .grant_index(lookup_index)
  );

  assign walker_link_valid = lookup_any;
  assign walker_link_cell  = cell_q[lookup_index];
  assign walker_link_tag   = lookup_index;

  // Releases, one per cycle over the slots holding a cell to free
  logic [SLOTS-1:0] releasing;
  logic [SLOTS-1:0] release_grant;
  logic release_any;
  logic [TAG_W-1:0] release_index;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      releasing[slot] = state_q[slot] == SLOT_RELEASE;
    end
  end

  hfg_round_robin #(
      .COUNT(SLOTS)
  ) u_release (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (releasing),
      .advance    (free_walker_ready),
      .grant      (release_grant),
      .grant_valid(release_any),
      .grant_index(release_index)
  );

  assign walker_free_valid = release_any;
  assign walker_free_cell  = cell_q[release_index];

  // Step each slot through its list
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic start;
    logic looked_up;
    logic returned;
    logic released;

    assign start = accept && free_slot == TAG_W'(slot);
    assign looked_up = lookup_grant[slot] && link_walker_ready;
    assign returned = link_walker_valid && link_walker_tag == TAG_W'(slot);
    assign released = release_grant[slot] && free_walker_ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[slot] <= SLOT_IDLE;
        remaining_q[slot] <= '0;
      end else begin
        case (state_q[slot])
          SLOT_IDLE: begin
            if (start) begin
              state_q[slot] <= (accept_cells > cells_t'(1)) ? SLOT_LOOKUP : SLOT_RELEASE;
              remaining_q[slot] <= accept_cells;
            end
          end
          SLOT_LOOKUP: begin
            if (looked_up) begin
              state_q[slot] <= SLOT_WAIT;
            end
          end
          SLOT_WAIT: begin
            if (returned) begin
              state_q[slot] <= SLOT_RELEASE;
            end
          end
          default: begin
            if (released) begin
              if (remaining_q[slot] > cells_t'(2)) begin
                state_q[slot] <= SLOT_LOOKUP;
              end else if (remaining_q[slot] == cells_t'(2)) begin
                state_q[slot] <= SLOT_RELEASE;
              end else begin
                state_q[slot] <= SLOT_IDLE;
              end
              remaining_q[slot] <= remaining_q[slot] - 1'b1;
            end
          end
        endcase
      end
    end

    // Cell under work and the link read back for it
    always_ff @(posedge clk) begin
      if (start) begin
        cell_q[slot] <= accept_head;
      end else if (released) begin
        cell_q[slot] <= next_q[slot];
      end
    end

    always_ff @(posedge clk) begin
      if (returned) begin
        next_q[slot] <= link_walker_next;
      end
    end
  end

endmodule
