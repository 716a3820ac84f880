// Classifier types
package hfg_classifier_pkg;

  import hfg_pkg::*;

  // Frames of one ingress port in flight
  localparam int unsigned ADMIT_FRAMES = 8;

  // A frame with a complete key stops counting this many cycles after its last beat, whatever the
  // buffer does. The value covers a frame behind seven others in the lookup slots of its port,
  // so the descriptor always comes while the frame is in flight.
  localparam int unsigned ADMIT_HOLD_CYCLES = 8 * NUM_PORTS + 8;

  // Header records held per port
  localparam int unsigned HEADER_DEPTH = 4;
  localparam int unsigned HEADER_W = $clog2(HEADER_DEPTH);
  localparam int unsigned OVERFLOW_W = $clog2(ADMIT_FRAMES + 1);

  // Descriptor timing in cycles after the first beat
  localparam int unsigned KEY_READY_CYCLE = 4;
  localparam int unsigned LOOKUP_LATENCY = 3;
  localparam int unsigned DESC_LATENCY = KEY_READY_CYCLE + NUM_PORTS - 1 + LOOKUP_LATENCY;
  localparam int unsigned DESC_DEADLINE = 15;

  // Cut-through rate rule
  localparam int unsigned CT_LAG_SLACK_BYTES = 640;
  localparam int unsigned CT_LEAD_SLACK_BYTES = 128;

  // Header fields
  localparam logic [ETHERTYPE_W-1:0] TPID_CUSTOMER = 16'h8100;
  localparam logic [ETHERTYPE_W-1:0] TPID_SERVICE = 16'h88A8;
  localparam logic [ETHERTYPE_W-1:0] ETHERTYPE_PTP = 16'h88F7;
  localparam logic [3:0] PTP_EVENT_LAST = 4'd3;
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned CORRECTION_OFFSET = 22;
  localparam int unsigned CORRECTION_BYTES = 8;

  typedef logic [HEADER_W-1:0] header_index_t;
  typedef logic [HEADER_W:0] header_pointer_t;
  typedef logic [OVERFLOW_W-1:0] overflow_count_t;
  typedef logic [CORRECTION_BYTES-1:0][7:0] correction_bytes_t;

  // Lookup part of a header record
  typedef struct packed {
    logic [MAC_W-1:0]       da;
    logic [VID_W-1:0]       vid;
    logic [ETHERTYPE_W-1:0] ethertype;
  } header_key_t;

  // Descriptor part of a header record
  typedef struct packed {
    seq_t       seq;
    bt_t        arrival;
    ts_t        sfd;
    logic       ptp_event;
    logic [1:0] tag_count;
  } header_info_t;

  // Flow result held in the result RAM
  typedef struct packed {
    port_t      egress;
    class_t     traffic_class;
    fwd_mode_e  mode;
    frame_len_t max_len;
  } flow_result_t;

  // Rate job identity
  typedef struct packed {
    logic  commit;
    logic  entry_valid;
    flow_t index;
  } rate_tag_t;

  // Beat and lane of the first correctionField byte
  function automatic logic [5:0] correction_position(logic [1:0] tag_count);
    return 6'(CORRECTION_OFFSET) + 6'(TAG_BYTES) * 6'(tag_count);
  endfunction

  // Correction bytes, first byte most significant
  function automatic corr_t correction_value(correction_bytes_t bytes);
    corr_t value;
    for (int unsigned index = 0; index < CORRECTION_BYTES; index++) begin
      value[8*(CORRECTION_BYTES-1-index)+:8] = bytes[index];
    end
    return value;
  endfunction

endpackage
