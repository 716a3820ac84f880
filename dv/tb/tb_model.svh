// Transaction-level model of the frame path

// Frames of one flow not yet out
class tb_flow_queue;
  tb_frame frames[$];
  int      next = 0;
  int      count = 0;
endclass

class tb_model;
  tb_cfg        cfg;
  tb_scoreboard scoreboard;
  tb_time     time_model;
  tb_frame    frames[$];
  tb_frame    by_tag[int unsigned];
  int         epoch = 0;
  int unsigned next_tag = 1;

  // Frames of each flow not yet out, in arrival order, by ingress x flows + flow
  tb_flow_queue flows[int];

  // Conditions that a test declares, because the model does not track them
  bit         cells_low = 0;
  bit         allow_resource_drops = 0;

  // A bad tail this many cycles before the launch drops the frame, one at or after it stomps
  int         bad_tail_margin = 4;

  function new(tb_cfg cfg, tb_time time_model);
    this.cfg = cfg;
    this.time_model = time_model;
  endfunction

  // Give a frame its identity and queue it in the model
  function void register(tb_frame frame);
    frame.set_tag({8'hA5, 24'(next_tag)});
    next_tag++;
    frame.epoch = epoch;
    frame.send_index = frames.size();
    frames.push_back(frame);
    if (frame.tag_offset >= 0) by_tag[frame.tag] = frame;
  endfunction

  // Cut-through departure of a frame
  function tb_time_t departure(tb_frame frame);
    return tb_time::floor_bt(frame.arrival_lt) + tb_time::from_latency(cfg.ct_latency);
  endfunction

  function longint departure_cycle(tb_frame frame);
    return time_model.first_cycle_at(departure(frame), frame.first_cycle);
  endfunction

  // Classify from the header, as the classifier must
  function void classify(tb_frame frame);
    tb_parse header = new(frame.data);
    tb_flow_cfg entry;
    int index;

    frame.key_complete = header.complete;
    frame.tag_count = header.tag_count;
    frame.vid = header.vid;
    frame.ethertype = header.ethertype;
    frame.corr_offset = header.header_length + 8;
    frame.ptp_event = header.complete && header.ethertype == 16'h88F7 &&
                      frame.length() > header.header_length &&
                      frame.data[header.header_length][3:0] <= 3;
    index = header.complete ? cfg.lookup(frame.ingress, frame.da(), header.vid, header.ethertype) :
        -1;
    frame.hit = index >= 0;
    frame.flow = index;
    if (!frame.hit) return;
    entry = cfg.flow[index];
    frame.egress = entry.egress;
    frame.traffic_class = entry.traffic_class;
    frame.mode = entry.mode;
    frame.max_len = entry.max_len;
    frame.protect = cfg.class_protect[entry.traffic_class];
  endfunction

  // Possible outcomes from the frame alone
  function void predict(tb_frame frame);
    int length = frame.length();
    frame.ct_offer = 0;
    frame.ct_expect = CT_NEVER;
    frame.sf_drop = DROP_NONE;
    if (!frame.hit) begin
      frame.may = drop_bit(DROP_LOOKUP_MISS);
      return;
    end
    if (frame.mode == FWD_DROP || frame.mode == FWD_RESERVED) begin
      frame.may = drop_bit(DROP_FLOW);
      return;
    end
    if (!cfg.port[frame.egress].enable) begin
      frame.may = drop_bit(DROP_DISABLED);
      return;
    end
    if (cells_low && !frame.protect) begin
      frame.may = drop_bit(DROP_RESERVE);
      return;
    end

    // Store-and-forward outcome
    if (frame.fcs_error) frame.sf_drop = DROP_FCS;
    else if (length < MIN_FRAME_BYTES) frame.sf_drop = DROP_RUNT;
    else if (length > frame.max_len || length > MAX_FRAME_BYTES) frame.sf_drop = DROP_OVERSIZE;
    frame.may = (frame.sf_drop == DROP_NONE) ? (tb_outcomes_t'(1) << MAY_SF) :
        drop_bit(frame.sf_drop);
    if (allow_resource_drops)
      frame.may |= drop_bit(DROP_NO_CELL) | drop_bit(DROP_OVERFLOW) | drop_bit(DROP_QUEUE_FULL);

    // Cut-through outcome, refined at the tail
    frame.ct_offer = frame.mode == FWD_CUT_THROUGH && cfg.class_cut_through[frame.traffic_class] &&
                     cfg.rate_ok(frame.flow);
    if (!frame.ct_offer) return;
    frame.ct_expect = CT_EITHER;
    if (frame.fcs_error) frame.may |= (tb_outcomes_t'(1) << MAY_CT_STOMP) | drop_bit(DROP_CT_BAD_TAIL);
    else if (length > frame.max_len) frame.may |= tb_outcomes_t'(1) << MAY_CT_STOMP;
    else frame.may |= tb_outcomes_t'(1) << MAY_CT;
  endfunction

  // First beat accepted
  function void rx_first(tb_frame frame);
    frame.epoch = epoch;
    classify(frame);
    predict(frame);
    if (frame.flow >= 0) begin
      int key = frame.ingress * NUM_FLOWS + frame.flow;
      if (!flows.exists(key)) flows[key] = new();
      frame.flow_position = flows[key].count;
      flows[key].count++;
      flows[key].frames.push_back(frame);
    end
  endfunction

  // Last beat accepted: a bad tail before the launch drops, after it stomps
  function void rx_tail(tb_frame frame);
    longint launch;
    if (!frame.ct_offer || !frame.fcs_error) return;
    launch = departure_cycle(frame);
    if (frame.last_cycle <= launch - bad_tail_margin)
      frame.may &= ~(tb_outcomes_t'(1) << MAY_CT_STOMP);
    else if (frame.last_cycle >= launch)
      frame.may &= ~drop_bit(DROP_CT_BAD_TAIL);
    if ((frame.may & drop_bit(DROP_CT_BAD_TAIL)) != 0 && scoreboard != null)
      scoreboard.idle_candidates[frame.egress].push_back(frame);
  endfunction

  function void rx_aborted(tb_frame frame);
    frame.may = drop_bit(DROP_RESET);
  endfunction

  // Reset: every frame not yet out is lost
  function void reset();
    foreach (frames[i])
      if (frames[i].epoch == epoch && !frames[i].captured) begin
        frames[i].may = drop_bit(DROP_RESET);
        frames[i].ct_expect = CT_EITHER;
      end
    flows.delete();
    epoch++;
  endfunction

  // Expected correctionField after the residence time is added, at 2^-40 ns
  function tb_time_t residence(tb_frame frame, tb_time_t launch_lt);
    // Work modulo 2^32 ns, as the SFD timestamp is
    bit [127:0] modulus = tb_time_t'(1) << (TB_TIME_FRAC + TS_NS_W);
    tb_time_t sfd = (tb_time_t'(frame.sfd.ns) << TB_TIME_FRAC) |
                    (tb_time_t'(frame.sfd.frac) << (TB_TIME_FRAC - TS_FRAC_W));
    tb_time_t launch = launch_lt % modulus;
    tb_time_t value = launch + tb_time::from_latency(cfg.port[frame.egress].egress_latency) +
                      tb_time::from_latency(cfg.port[frame.ingress].ingress_latency) + modulus -
                      sfd;
    return value % modulus;
  endfunction

  function longint signed field64(const ref byte unsigned data[$], input int offset);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) value[8*(7-i)+:8] = data[offset+i];
    return longint'(value);
  endfunction
endclass
