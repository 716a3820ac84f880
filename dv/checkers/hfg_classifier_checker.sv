// Ingress classifier checker
module hfg_classifier_checker
  import hfg_build_pkg::NUM_FLOWS;
  import hfg_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic              [NUM_PORTS-1:0] rx_class_valid,
    input logic              [NUM_PORTS-1:0] admit_class_valid,
    input logic              [NUM_PORTS-1:0] admit_class_drop,
    input beat_t             [NUM_PORTS-1:0] rx_class_beat,
    input ts_t               [NUM_PORTS-1:0] rx_class_sfd,
    input bt_t                               time_class_now,
    input byte_time_t        [NUM_PORTS-1:0] time_class_byte_time,
    input config_t                           regs_class_config,
    input logic                              regs_class_flow_write,
    input flow_t                             regs_class_flow_index,
    input flow_entry_t                       regs_class_flow_entry,
    input logic                              class_mode_desc_valid,
    input ingress_desc_t                     class_mode_desc,
    input logic              [NUM_PORTS-1:0] class_buffer_runt,
    input classifier_event_t [NUM_PORTS-1:0] class_stats_event
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Figures of the specification
  localparam int unsigned DESC_DEADLINE = 15;
  localparam int unsigned PACED_KEY_CYCLE = 4;
  localparam int unsigned SLOT_TO_DESC = 3;
  localparam int unsigned COMMIT_SPACING = 8;
  localparam int unsigned COMMIT_SETTLE = 12;
  localparam int unsigned SWEEP_SETTLE = NUM_FLOWS + 16;
  localparam longint unsigned LAG_SLACK = 640;
  localparam longint unsigned LEAD_SLACK = 128;
  localparam int unsigned HEADER_RECORDS = 4;

  // Earlier frames of a port that can still hold a record or wait at a key beat
  localparam int unsigned LOOK_BACK = 16;

  // Frames remembered per port, one per sequence number
  localparam int unsigned FRAME_SLOTS = 2 ** SEQ_W;
  localparam int unsigned HEADER_BYTES = 40;

  typedef struct packed {
    logic [31:0]                  first_cycle;
    logic [31:0]                  key_cycle;
    logic                         key_ready;
    logic                         key_complete;
    logic                         ptp_event;
    logic [1:0]                   tag_count;
    logic                         ended;
    bt_t                          arrival;
    ts_t                          sfd;
    logic [15:0]                  length;
    logic [HEADER_BYTES-1:0][7:0] header;
  } frame_t;

  frame_t                      frames           [NUM_PORTS] [FRAME_SLOTS];
  logic        [         31:0] desc_cycle_q     [NUM_PORTS] [FRAME_SLOTS];
  logic                        overflowed_q     [NUM_PORTS] [FRAME_SLOTS];
  frame_t                      current_q        [NUM_PORTS];
  logic        [NUM_PORTS-1:0] admitted_q;
  logic        [NUM_PORTS-1:0] runt_event_q;
  logic        [NUM_PORTS-1:0] admit_event_q;
  logic        [         31:0] cycle_q;
  logic        [         31:0] last_commit_q;
  logic        [         31:0] last_byte_time_q;
  logic        [         31:0] sweep_commits_q;
  logic                        commit_seen_q;
  byte_time_t  [NUM_PORTS-1:0] byte_time_q;
  logic        [NUM_PORTS-1:0] in_frame_q;
  seq_t        [NUM_PORTS-1:0] frame_seq_q;
  seq_t        [NUM_PORTS-1:0] desc_seq_q;
  logic        [         31:0] started_q        [NUM_PORTS];
  logic        [         31:0] described_q      [NUM_PORTS];
  logic        [         31:0] last_desc_q      [NUM_PORTS];
  logic        [NUM_PORTS-1:0] described_once_q;
  logic        [NUM_PORTS-1:0] frame_event_q;
  logic        [NUM_PORTS-1:0] fcs_event_q;
  logic                        desc_recorded;
  frame_len_t  [NUM_PORTS-1:0] bytes_event_q;
  flow_entry_t                 shadow           [NUM_FLOWS];

  // Header fields of a frame as the specification defines them
  function automatic logic [15:0] field(frame_t frame, int unsigned offset);
    return {frame.header[offset], frame.header[offset+1]};
  endfunction

  function automatic logic is_outer(logic [15:0] tpid);
    return tpid == 16'h8100 || tpid == 16'h88A8;
  endfunction

  // Tags, or 3 while the header is too short to tell the EtherType
  function automatic logic [1:0] tags_seen(frame_t frame);
    if (frame.length < 14) return 2'd3;
    if (!is_outer(field(frame, 12))) return 2'd0;
    if (frame.length < 18) return 2'd3;
    if (field(frame, 16) != 16'h8100) return 2'd1;
    if (frame.length < 22) return 2'd3;
    return 2'd2;
  endfunction

  function automatic flow_key_t frame_key(frame_t frame, port_t port);
    flow_key_t   key;
    int unsigned tags;
    tags = int'(frame.tag_count);
    key.ingress = port;
    key.da = {
      frame.header[0],
      frame.header[1],
      frame.header[2],
      frame.header[3],
      frame.header[4],
      frame.header[5]
    };
    key.vid = (tags == 0) ? '0 : {frame.header[14][3:0], frame.header[15]};
    key.ethertype = field(frame, 12 + 4 * tags);
    return key;
  endfunction

  function automatic corr_t frame_correction(frame_t frame);
    corr_t value;
    int unsigned offset;
    offset = 22 + 4 * int'(frame.tag_count);
    value  = '0;
    for (int unsigned index = 0; index < 8; index++) begin
      if (offset + index < int'(frame.length)) begin
        value[63-8*index-:8] = frame.header[offset+index];
      end
    end
    return value;
  endfunction

  // Rate rule with the slack constants of the specification
  function automatic logic rate_allowed(byte_time_t ingress, byte_time_t egress,
                                        frame_len_t max_len);
    longint unsigned difference;
    if (egress > ingress) begin
      difference = longint'(egress) - longint'(ingress);
      return longint'(max_len) * difference <= LAG_SLACK * longint'(egress);
    end
    difference = longint'(ingress) - longint'(egress);
    return longint'(max_len) * difference <= LEAD_SLACK * longint'(ingress);
  endfunction

  // Follow every frame on RX
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      in_frame_q <= '0;
      frame_seq_q <= '0;
      desc_seq_q <= '0;
      described_once_q <= '0;
      frame_event_q <= '0;
      fcs_event_q <= '0;
      bytes_event_q <= '0;
      admitted_q <= '0;
      runt_event_q <= '0;
      admit_event_q <= '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        started_q[port]   <= '0;
        described_q[port] <= '0;
        last_desc_q[port] <= '0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        frame_event_q[port] <= 1'b0;
        fcs_event_q[port]   <= 1'b0;
        bytes_event_q[port] <= '0;
        runt_event_q[port] <= 1'b0;
        admit_event_q[port] <= 1'b0;
        if (rx_class_valid[port]) begin
          frame_t frame;
          seq_t   seq;
          logic   admitted;
          seq = frame_seq_q[port];
          admitted = in_frame_q[port] ? admitted_q[port] : admit_class_valid[port];
          if (!in_frame_q[port]) begin
            frame = '0;
            frame.first_cycle = cycle_q;
            frame.arrival = time_class_now;
            frame.sfd = rx_class_sfd[port];
            admitted_q[port] <= admit_class_valid[port];
            admit_event_q[port] <= !admit_class_valid[port];
          end else begin
            frame = current_q[port];
          end
          for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
            if (rx_class_beat[port].keep[lane]) begin
              if (int'(frame.length) < HEADER_BYTES) begin
                frame.header[frame.length] = rx_class_beat[port].data[8*lane+:8];
              end
              frame.length = frame.length + 1;
            end
          end
          if (admitted && !frame.key_ready &&
              (tags_seen(frame) != 2'd3 || rx_class_beat[port].last)) begin
            frame.key_ready = 1'b1;
            frame.key_cycle = cycle_q + 1;
            frame.key_complete = (tags_seen(frame) != 2'd3);
            if (frame.key_complete) begin
              started_q[port] <= started_q[port] + 1;
            end
            frame.tag_count = frame.key_complete ? tags_seen(frame) : 2'd0;
            frame.ptp_event = frame.key_complete && field(frame, 12 + 4 * int'(frame.tag_count)) ==
                16'h88F7 && int'(frame.length) > 14 + 4 * int'(frame.tag_count) &&
                frame.header[14+4*int'(frame.tag_count)][3:0] <= 4'd3;
          end
          if (rx_class_beat[port].last) begin
            frame.ended = 1'b1;
            if (admitted && frame.key_complete) begin
              frame_seq_q[port] <= seq + 1'b1;
            end
            runt_event_q[port] <= admitted && !frame.key_complete;
            frame_event_q[port] <= 1'b1;
            fcs_event_q[port] <= rx_class_beat[port].fcs_error;
            bytes_event_q[port] <= (frame.length > 16'((1 << FRAME_LEN_W) - 1)) ? '1 :
                frame_len_t'(frame.length);
          end
          in_frame_q[port] <= !rx_class_beat[port].last;
          current_q[port]  <= frame;
          if (admitted && frame.key_complete) begin
            frames[port][seq] <= frame;
          end
        end
      end
      if (class_mode_desc_valid && int'(class_mode_desc.ingress) < NUM_PORTS) begin
        desc_seq_q[class_mode_desc.ingress] <= desc_seq_q[class_mode_desc.ingress] + 1'b1;
        described_q[class_mode_desc.ingress] <= described_q[class_mode_desc.ingress] + 1;
        last_desc_q[class_mode_desc.ingress] <= cycle_q;
        desc_cycle_q[class_mode_desc.ingress][class_mode_desc.seq] <= cycle_q;
        overflowed_q[class_mode_desc.ingress][class_mode_desc.seq] <= !desc_recorded;
        described_once_q[class_mode_desc.ingress] <= 1'b1;
      end
    end
  end

  // Mirror the committed flow entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_seen_q <= 1'b0;
      last_commit_q <= '0;
      for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
        shadow[flow] <= '0;
      end
    end else if (regs_class_flow_write) begin
      commit_seen_q <= 1'b1;
      last_commit_q <= cycle_q;
      shadow[regs_class_flow_index] <= regs_class_flow_entry;
    end
  end

  // Keep the class table of the previous cycle
  // A descriptor carries the class bits of the cycle before it, which is two cycles after its
  // lookup slot.
  class_entry_t [NUM_CLASSES-1:0] class_table_q;

  always @(posedge clk) begin
    class_table_q <= regs_class_config.class_table;
  end

  // Note byte time changes and the commits that delay the sweep after them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_time_q <= '0;
      last_byte_time_q <= '0;
      sweep_commits_q <= '0;
    end else if (time_class_byte_time != byte_time_q) begin
      byte_time_q <= time_class_byte_time;
      last_byte_time_q <= cycle_q;
      sweep_commits_q <= '0;
    end else if (regs_class_flow_write) begin
      sweep_commits_q <= sweep_commits_q + 1;
    end
  end

  // Expected descriptor from the frame and the mirrored table
  frame_t             desc_frame;
  port_t              desc_port;
  flow_key_t          desc_key;
  logic               expect_hit;
  flow_t              expect_flow;
  flow_entry_t        expect_entry;
  logic               table_settled;
  logic               rate_settled;
  logic               expect_rate;
  logic        [31:0] latency;
  logic               port_clear;
  logic               paced;
  logic        [ 5:0] expect_position;

  assign desc_port = class_mode_desc.ingress;

  always_comb begin
    desc_frame = frames[int'(desc_port)%NUM_PORTS][class_mode_desc.seq];
    desc_key = frame_key(desc_frame, desc_port);
    expect_hit = 1'b0;
    expect_flow = '0;
    expect_entry = '0;
    for (int flow = NUM_FLOWS - 1; flow >= 0; flow --) begin
      if (shadow[flow].valid && shadow[flow].key == desc_key) begin
        expect_hit   = desc_frame.key_complete;
        expect_flow  = flow_t'(flow);
        expect_entry = shadow[flow];
      end
    end
    table_settled = !commit_seen_q ||
        (cycle_q - last_commit_q >= 32'(SLOT_TO_DESC + COMMIT_SETTLE));
    rate_settled = table_settled && (cycle_q - last_byte_time_q >=
                                     32'(SWEEP_SETTLE) + COMMIT_SPACING * sweep_commits_q);
    expect_rate = (int'(expect_entry.egress) < NUM_PORTS) && rate_allowed(
      time_class_byte_time[int'(desc_port)%NUM_PORTS],
      time_class_byte_time[int'(expect_entry.egress)%NUM_PORTS],
      expect_entry.max_len
    );
    expect_position = 6'(22 + 4 * int'(class_mode_desc.status.tag_count));
    latency = cycle_q - desc_frame.first_cycle;
    paced = desc_frame.key_cycle - desc_frame.first_cycle <= 32'(PACED_KEY_CYCLE);
    port_clear = !described_once_q[int'(desc_port)%NUM_PORTS] ||
        (last_desc_q[int'(desc_port)%NUM_PORTS] <= desc_frame.key_cycle + 2);
  end

  // Decide record or overflow frame once every earlier frame of the port has its descriptor. In
  // the cycle of the key beat, a record is held until the cycle before its descriptor and an
  // overflow frame waits until three cycles before its descriptor.
  always_comb begin
    int unsigned        records;
    logic               overflow_waiting;
    logic        [31:0] key_beat;
    port_t              port;
    records = 0;
    overflow_waiting = 1'b0;
    key_beat = desc_frame.key_cycle - 1;
    port = port_t'(int'(desc_port) % NUM_PORTS);
    for (int unsigned back = 1; back <= LOOK_BACK; back++) begin
      seq_t earlier;
      earlier = class_mode_desc.seq - seq_t'(back);
      if (32'(back) <= described_q[port]) begin
        if (!overflowed_q[port][earlier] && desc_cycle_q[port][earlier] > key_beat) begin
          records++;
        end
        if (overflowed_q[port][earlier] && desc_cycle_q[port][earlier] >= key_beat + 3) begin
          overflow_waiting = 1'b1;
        end
      end
    end
    desc_recorded = records < HEADER_RECORDS && !overflow_waiting;
  end

  // Oldest frame of each port still waiting for its descriptor
  logic [NUM_PORTS-1:0] overdue;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      frame_t oldest;
      logic [31:0] ready;
      oldest = frames[port][desc_seq_q[port]];
      ready  = oldest.key_cycle;
      if (described_once_q[port] && last_desc_q[port] > ready + 2) begin
        ready = last_desc_q[port] - 2;
      end
      overdue[port] = (started_q[port] != described_q[port]) && oldest.key_ready &&
          (cycle_q > ready + NUM_PORTS + 2);
    end
  end

  // One descriptor per frame, in frame order, in the owner's slot
  a_desc_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid |-> int'(class_mode_desc.ingress) < NUM_PORTS)
  else $error("descriptor for port %0d", class_mode_desc.ingress);

  a_desc_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid |->
                   (cycle_q >= SLOT_TO_DESC) &&
                   ((cycle_q - SLOT_TO_DESC) % NUM_PORTS == 32'(class_mode_desc.ingress)))
  else $error("descriptor for port %0d outside its slot", class_mode_desc.ingress);

  a_desc_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid |->
                   started_q[int'(desc_port)%NUM_PORTS] != described_q[int'(desc_port)%NUM_PORTS])
  else $error("descriptor for port %0d without a frame", desc_port);

  a_desc_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid |->
                   class_mode_desc.seq == desc_seq_q[int'(desc_port)%NUM_PORTS])
  else
    $error(
        "port %0d descriptor seq %0d, expected %0d",
        desc_port,
        class_mode_desc.seq,
        desc_seq_q[int'(desc_port)%NUM_PORTS]
    );

  a_desc_after_key :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid |->
                   desc_frame.key_ready && cycle_q >= desc_frame.key_cycle + SLOT_TO_DESC)
  else $error("port %0d descriptor before its key", desc_port);

  // Latency
  a_desc_deadline :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && paced && port_clear |-> latency <= DESC_DEADLINE)
  else
    $error(
        "port %0d seq %0d descriptor %0d cycles after the first beat",
        desc_port,
        class_mode_desc.seq,
        latency
    );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_service :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !overdue[port])
    else $error("port %0d frame %0d waits past its slot", port, desc_seq_q[port]);

    // Events
    a_frame_event :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     class_stats_event[port].rx_frame == frame_event_q[port] &&
                     class_stats_event[port].fcs_error == fcs_event_q[port] &&
                     (!frame_event_q[port] || class_stats_event[port].rx_bytes == bytes_event_q[port]))
    else $error("port %0d frame event differs", port);

    a_runt_event :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     class_stats_event[port].runt_drop == runt_event_q[port] &&
                     class_buffer_runt[port] == runt_event_q[port])
    else $error("port %0d runt event differs", port);

    a_admit_event :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     class_stats_event[port].admit_drop == admit_event_q[port] &&
                     admit_class_drop[port] == admit_event_q[port])
    else $error("port %0d admission drop event differs", port);

    // Admission takes or leaves whole frames
    a_admit_whole :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     in_frame_q[port] |-> admit_class_valid[port] ==
                     (rx_class_valid[port] && admitted_q[port]))
    else $error("port %0d admission changed inside a frame", port);

    a_admit_accepted :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     admit_class_valid[port] |-> rx_class_valid[port])
    else $error("port %0d admitted a beat that RX did not accept", port);

    a_miss_event :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     class_stats_event[port].lookup_miss ==
                     (class_mode_desc_valid && class_mode_desc.ingress == port_t'(port) &&
                      !class_mode_desc.hit))
    else $error("port %0d miss event differs", port);

    a_drop_event :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     class_stats_event[port].flow_drop ==
                     (class_mode_desc_valid && class_mode_desc.ingress == port_t'(port) &&
                      class_mode_desc.hit && class_mode_desc.mode == FWD_DROP))
    else $error("port %0d drop event differs", port);
  end

  // Parse results
  a_parse_tags :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && desc_recorded && desc_frame.key_complete |->
                   class_mode_desc.status.tag_count == desc_frame.tag_count)
  else
    $error(
        "port %0d tags %0d, expected %0d",
        desc_port,
        class_mode_desc.status.tag_count,
        desc_frame.tag_count
    );

  a_parse_ptp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && desc_recorded |->
                   class_mode_desc.status.ptp_event == desc_frame.ptp_event)
  else
    $error(
        "port %0d PTP event %0b, expected %0b",
        desc_port,
        class_mode_desc.status.ptp_event,
        desc_frame.ptp_event
    );

  a_parse_position :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && class_mode_desc.status.ptp_event |->
                   {class_mode_desc.status.corr_beat, class_mode_desc.status.corr_lane} ==
                   expect_position)
  else $error("port %0d correctionField position differs", desc_port);

  a_correction_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && class_mode_desc.status.ptp_event |->
                   desc_frame.ended ||
                   int'(desc_frame.length) >= 30 + 4 * int'(desc_frame.tag_count))
  else $error("port %0d descriptor before its correctionField", desc_port);

  a_correction :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && desc_recorded |->
                   class_mode_desc.correction ==
                   (desc_frame.ptp_event ? frame_correction(
      desc_frame
  ) : '0))
  else
    $error(
        "port %0d correction %h, expected %h",
        desc_port,
        class_mode_desc.correction,
        frame_correction(
            desc_frame
        )
    );

  a_arrival :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && desc_recorded |->
                   class_mode_desc.arrival == desc_frame.arrival &&
                   class_mode_desc.sfd == desc_frame.sfd)
  else $error("port %0d arrival or SFD timestamp differs", desc_port);

  a_overflow_miss :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && !desc_recorded |-> !class_mode_desc.hit)
  else $error("port %0d seq %0d overflow frame with a hit", desc_port, class_mode_desc.seq);

  // Lookup against the mirrored table
  a_lookup_hit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && desc_recorded && table_settled |->
                   class_mode_desc.hit == expect_hit &&
                   (!expect_hit || (class_mode_desc.flow == expect_flow &&
                                    class_mode_desc.egress == expect_entry.egress &&
                                    class_mode_desc.traffic_class == expect_entry.traffic_class &&
                                    class_mode_desc.mode == expect_entry.mode &&
                                    class_mode_desc.max_len == expect_entry.max_len)))
  else
    $error(
        "port %0d seq %0d hit %0b flow %0d, expected hit %0b flow %0d",
        desc_port,
        class_mode_desc.seq,
        class_mode_desc.hit,
        class_mode_desc.flow,
        expect_hit,
        expect_flow
    );

  a_miss_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && !class_mode_desc.hit |->
                   class_mode_desc.mode == FWD_DROP && !class_mode_desc.status.ct_allowed &&
                   !class_mode_desc.status.protect)
  else $error("port %0d miss with flow fields", desc_port);

  a_status_class :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && class_mode_desc.hit |->
                   class_mode_desc.status.protect ==
                   class_table_q[class_mode_desc.traffic_class].protect &&
                   (!class_mode_desc.status.ct_allowed ||
                    (class_mode_desc.mode == FWD_CUT_THROUGH &&
                     class_table_q[class_mode_desc.traffic_class].cut_through)))
  else $error("port %0d status bits disagree with the class table", desc_port);

  a_status_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_mode_desc_valid && class_mode_desc.hit && rate_settled &&
                   class_mode_desc.mode == FWD_CUT_THROUGH &&
                   class_table_q[class_mode_desc.traffic_class].cut_through |->
                   class_mode_desc.status.ct_allowed == expect_rate)
  else
    $error(
        "port %0d flow %0d cut-through %0b, rate rule gives %0b",
        desc_port,
        class_mode_desc.flow,
        class_mode_desc.status.ct_allowed,
        expect_rate
    );

  // Inputs the classifier relies on
  a_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   regs_class_flow_write |-> ##1 !regs_class_flow_write [* COMMIT_SPACING - 1])
  else $error("flow commits closer than %0d cycles", COMMIT_SPACING);

  // Reset and known values
  // A reset held from time zero clears the flops only at the first edge
  int unsigned edges_q = 0;

  always @(posedge clk) begin
    edges_q <= edges_q + 1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && edges_q != 0 |-> !class_mode_desc_valid)
  else $error("descriptor during reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {class_mode_desc_valid, class_stats_event}
  ) && (!class_mode_desc_valid || !$isunknown(
      class_mode_desc
  )))
  else $error("unknown classifier output");

endmodule
