// Mode selector types
package hfg_mode_pkg;

  import hfg_pkg::*;

  // Frame contexts held per ingress port. A frame can keep its context for up to H - 2 cycles after
  // it leaves flight, so the eight frames in flight share the queue with at most eight more.
  localparam int unsigned CONTEXT_DEPTH = 16;
  localparam int unsigned CONTEXT_W = $clog2(CONTEXT_DEPTH);
  typedef logic [CONTEXT_W-1:0] slot_t;

  // Dropped lists waiting per ingress port. Admission and the late tail records let a port drop at
  // most 24 frames faster than the release merge drains it in any build, so the list never fills.
  localparam int unsigned RELEASE_PORT_DEPTH = 25;

  // Header decision pipeline, aligned with the header result
  localparam int unsigned DECISION_STAGES = 6;
  localparam int unsigned RESULT_STAGE = 5;

  // Outcome known from the descriptor
  typedef enum logic [2:0] {
    HEAD_FORWARD   = 3'd0,
    HEAD_MISS      = 3'd1,
    HEAD_FLOW_DROP = 3'd2,
    HEAD_DISABLED  = 3'd3,
    HEAD_RESERVE   = 3'd4
  } head_outcome_e;

  // Frame context from the descriptor
  typedef struct packed {
    seq_t          seq;
    head_outcome_e outcome;
    port_t         egress;
    status_t       status;
    frame_len_t    max_len;
    ts_t           sfd;
    corr_t         correction;
  } context_t;

  // Frame waiting for its header result
  typedef struct packed {
    logic  cut_through;
    port_t ingress;
    seq_t  seq;
    slot_t slot;
  } decision_t;

  // First request at or after the pointer
  function automatic logic [NUM_PORTS-1:0] round_robin(logic [NUM_PORTS-1:0] request,
                                                       port_t pointer);
    logic [NUM_PORTS-1:0] pick;
    logic found;
    pick  = '0;
    found = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!found && request[port] && port_t'(port) >= pointer) begin
        pick[port] = 1'b1;
        found = 1'b1;
      end
    end

    // Wrap around to the lowest port
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!found && request[port]) begin
        pick[port] = 1'b1;
        found = 1'b1;
      end
    end
    return pick;
  endfunction

  // Port after the lowest set bit
  function automatic port_t pointer_after(logic [NUM_PORTS-1:0] one_hot);
    port_t pointer;
    pointer = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (one_hot[port]) begin
        pointer = (port >= NUM_PORTS - 1) ? '0 : port_t'(port + 1);
      end
    end
    return pointer;
  endfunction

endpackage
