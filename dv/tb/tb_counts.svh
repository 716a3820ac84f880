// Counter values the model allows

typedef enum int {
  COUNT_RX_FRAMES,
  COUNT_RX_BYTES,
  COUNT_FCS_ERRORS,
  COUNT_LOOKUP_MISS,
  COUNT_FLOW_DROP,
  COUNT_NO_CELL_DROP,
  COUNT_OVERFLOW_DROP,
  COUNT_TAP_FAULT,
  COUNT_CUT_THROUGH,
  COUNT_STORE_FORWARD,
  COUNT_FCS_DROP,
  COUNT_RUNT_DROP,
  COUNT_OVERSIZE_DROP,
  COUNT_RESERVE_DROP,
  COUNT_DISABLED_DROP,
  COUNT_CT_BAD_TAIL_DROP,
  COUNT_QUEUE_FULL_DROP,
  COUNT_NO_GAP_DROP,
  COUNT_COMMIT_REFUSED,
  COUNT_TX_FRAMES,
  COUNT_TX_BYTES,
  COUNT_STOMP,
  COUNT_LATE_LAUNCH,
  COUNT_LATE_DROP,
  COUNT_ADMIT_DROP,
  COUNTERS
} tb_counter_e;

// Counter increments of one way a frame can have gone
class tb_scenario;
  tb_counter_e counter[$];
  int          port[$];

  function void add(tb_counter_e counter, int port);
    this.counter.push_back(counter);
    this.port.push_back(port);
  endfunction

  function int count(tb_counter_e counter, int port);
    int n = 0;
    foreach (this.counter[i]) if (this.counter[i] == counter && this.port[i] == port) n++;
    return n;
  endfunction
endclass

class tb_counts;
  longint low[COUNTERS][NUM_PORTS];
  longint high[COUNTERS][NUM_PORTS];

  function void add(tb_counter_e counter, int port, longint low_value, longint high_value);
    low[counter][port] += low_value;
    high[counter][port] += high_value;
  endfunction

  // Ways a dropped frame can have gone, from the reasons the model allows
  function void drop_scenarios(tb_model model, tb_frame frame, ref tb_scenario list[$]);
    for (int r = 1; r < DROP_REASONS; r++) begin
      tb_scenario way;
      if (!frame.may[MAY_DROP+r] || r == DROP_RESET) continue;
      way = new();
      case (tb_drop_e'(r))
        DROP_LOOKUP_MISS: way.add(COUNT_LOOKUP_MISS, frame.ingress);
        DROP_FLOW: way.add(COUNT_FLOW_DROP, frame.ingress);
        DROP_DISABLED: way.add(COUNT_DISABLED_DROP, frame.ingress);
        DROP_RESERVE: way.add(COUNT_RESERVE_DROP, frame.ingress);
        DROP_FCS: way.add(COUNT_FCS_DROP, frame.ingress);
        DROP_RUNT: way.add(COUNT_RUNT_DROP, frame.ingress);
        DROP_OVERSIZE: way.add(COUNT_OVERSIZE_DROP, frame.ingress);
        DROP_NO_CELL: way.add(COUNT_NO_CELL_DROP, frame.ingress);
        DROP_OVERFLOW: way.add(COUNT_OVERFLOW_DROP, frame.ingress);
        DROP_QUEUE_FULL: begin
          way.add(COUNT_STORE_FORWARD, frame.ingress);
          way.add(COUNT_QUEUE_FULL_DROP, frame.egress);
        end
        DROP_NO_GAP: begin
          way.add(COUNT_STORE_FORWARD, frame.ingress);
          way.add(COUNT_NO_GAP_DROP, frame.egress);
        end
        DROP_ADMIT: way.add(COUNT_ADMIT_DROP, frame.ingress);
        DROP_LATE: begin
          tb_scenario late = new();
          way.add(COUNT_STORE_FORWARD, frame.ingress);
          way.add(COUNT_LATE_DROP, frame.egress);
          late.add(COUNT_STORE_FORWARD, frame.ingress);
          late.add(COUNT_LATE_DROP, frame.egress);
          late.add(COUNT_LATE_LAUNCH, frame.egress);
          list.push_back(late);
        end
        DROP_CT_BAD_TAIL: begin
          way.add(COUNT_CUT_THROUGH, frame.ingress);
          way.add(COUNT_CT_BAD_TAIL_DROP, frame.ingress);
        end
        DROP_TAP_FAULT: way.add(COUNT_CUT_THROUGH, frame.ingress);
        default: ;
      endcase
      list.push_back(way);
    end
  endfunction

  // Counts of the frames since the last reset, from what left and what the model allows
  function void collect(tb_model model, tb_scoreboard scoreboard);
    foreach (low[c, p]) begin
      low[c][p] = 0;
      high[c][p] = 0;
    end
    foreach (model.frames[i]) begin
      tb_frame frame = model.frames[i];
      tb_scenario ways[$];
      if (frame.epoch != model.epoch || !frame.done || frame.aborted) continue;
      add(COUNT_RX_FRAMES, frame.ingress, 1, 1);
      add(COUNT_RX_BYTES, frame.ingress, frame.length(), frame.length());
      if (frame.fcs_error) add(COUNT_FCS_ERRORS, frame.ingress, 1, 1);

      if (frame.captured) begin
        tb_scenario way = new();
        if (frame.was_ct) way.add(COUNT_CUT_THROUGH, frame.ingress);
        else way.add(COUNT_STORE_FORWARD, frame.ingress);
        ways.push_back(way);
      end else drop_scenarios(model, frame, ways);

      // Each counter ranges over the ways the frame can have gone
      for (int c = 0; c < COUNTERS; c++)
        for (int p = 0; p < NUM_PORTS; p++) begin
          int least = 1 << 30;
          int most = 0;
          foreach (ways[w]) begin
            int n = ways[w].count(tb_counter_e'(c), p);
            if (n < least) least = n;
            if (n > most) most = n;
          end
          if (ways.size() != 0 && most != 0) add(tb_counter_e'(c), p, least, most);
        end
    end
    foreach (model.commits_refused[p])
      add(COUNT_COMMIT_REFUSED, p, model.commits_refused[p], model.commits_refused[p]);
    foreach (scoreboard.tx_frames_epoch[p]) begin
      add(COUNT_TX_FRAMES, p, scoreboard.tx_frames_epoch[p], scoreboard.tx_frames_epoch[p]);
      add(COUNT_TX_BYTES, p, scoreboard.tx_bytes_epoch[p], scoreboard.tx_bytes_epoch[p]);
      add(COUNT_STOMP, p, scoreboard.stomps_epoch[p], scoreboard.stomps_epoch[p]);
      add(COUNT_LATE_LAUNCH, p, scoreboard.late_low[p], scoreboard.late_high[p]);
      if (scoreboard.allow_tap_faults) add(COUNT_TAP_FAULT, p, 0, 1 << 30);
    end
  endfunction

  // Compare one counter read from the block
  function void check(tb_counter_e counter, int port, longint value);
    if (value < low[counter][port] || value > high[counter][port])
      tb_log::error($sformatf("counter %s of port %0d is %0d, expected %0d%s", counter.name(), port,
                              value, low[counter][port],
                              (high[counter][port] != low[counter][port]) ?
                                  $sformatf(" to %0d", high[counter][port]) : ""));
  endfunction
endclass

// Tail queues of one egress replayed from its arrivals and its departures on TX. The launcher and
// the departure queue hold 132 bookings, and each class queue holds 32 requests counted with the
// calendar's intake stages.
class tb_queue_replay;
  int bookings = 132;
  int waiting = 32;

  // Cycles from a last RX beat to the calendar taking the tail request
  int take_early = 1;
  int take_late = 41;

  // Cycles from the last TX beat of a frame to the booking of a queued request in its place
  int free_early = 1;
  int free_late = 12;

  // Verdicts per frame: must drop, must be kept or either
  tb_frame frames[$];
  bit      must_drop[$];
  bit      must_keep[$];
  int      dropped_low[2];
  int      dropped_high[2];
  int      offered[2];

  // Log every arrival of the pessimistic replay from this cycle on, when not negative
  longint  trace_from = -1;

  // Fullest state of the pessimistic replay
  int      peak_held;
  int      peak_queued[2];

  // Replay one bound of the timing. The optimistic bound frees places early and takes requests
  // late, so it drops the fewest frames.
  function void replay(tb_scoreboard scoreboard, int port, bit optimistic, ref bit dropped[$]);
    longint events[$];
    int held = 0;
    int queued[2] = '{0, 0};
    int take = optimistic ? take_late : take_early;
    int free = optimistic ? free_early : free_late;
    dropped.delete();
    peak_held = 0;
    peak_queued = '{0, 0};

    // Encode cycle, order within the cycle and index, so that a plain sort orders the events
    foreach (frames[i]) begin
      dropped.push_back(0);
      events.push_back(((frames[i].last_cycle + take) << 22) | (longint'(optimistic) << 21) |
                       longint'(i));
    end
    foreach (scoreboard.departed_cycle[port][i])
      events.push_back(((scoreboard.departed_cycle[port][i] + free) << 22) |
                       (longint'(!optimistic) << 21) | (longint'(1) << 20));
    events.sort();

    foreach (events[e]) begin
      bit departure = events[e][20];
      int index = int'(events[e] & 64'hF_FFFF);
      if (departure) begin
        if (held > 0) held--;
        if (queued[1] > 0) begin
          queued[1]--;
          held++;
        end else if (queued[0] > 0) begin
          queued[0]--;
          held++;
        end
      end else begin
        int protect = frames[index].protect;
        if (held < bookings && queued[0] == 0 && queued[1] == 0) held++;
        else if (queued[protect] < waiting) queued[protect]++;
        else dropped[index] = 1;
        if (!optimistic && trace_from >= 0 && frames[index].last_cycle >= trace_from)
          tb_log::info($sformatf("queues: %s taken at %0d with %0d booked, %0d and %0d waiting%s",
                                 frames[index].describe(), events[e] >> 22, held, queued[0],
                                 queued[1], dropped[index] ? ", dropped" :
                                 frames[index].captured ? "" : ", dropped by the block"));
      end
      if (held > peak_held) peak_held = held;
      foreach (queued[c]) if (queued[c] > peak_queued[c]) peak_queued[c] = queued[c];
    end
  endfunction

  // Decide every stored frame to a port, and narrow each frame's outcomes to the verdict
  function void predict(tb_model model, tb_scoreboard scoreboard, int port);
    bit fewest[$];
    bit most[$];
    frames.delete();
    must_drop.delete();
    must_keep.delete();
    foreach (model.frames[i]) begin
      tb_frame frame = model.frames[i];
      if (frame.epoch != model.epoch || !frame.done || frame.aborted || !frame.hit ||
          frame.egress != port || frame.sf_drop != DROP_NONE ||
          !(frame.captured || (frame.may & drop_bit(DROP_QUEUE_FULL)) != 0))
        continue;
      if (frame.ct_offer)
        tb_log::error($sformatf("queues: %s may cut through, which the replay does not follow",
                                frame.describe()));
      frames.push_back(frame);
    end
    if (frames.size() >= (1 << 20)) $fatal(1, "queues: too many frames to replay");

    replay(scoreboard, port, 1, fewest);
    replay(scoreboard, port, 0, most);
    dropped_low = '{0, 0};
    dropped_high = '{0, 0};
    offered = '{0, 0};
    foreach (frames[i]) begin
      tb_frame frame = frames[i];
      must_drop.push_back(fewest[i] && most[i]);
      must_keep.push_back(!fewest[i] && !most[i]);
      offered[frame.protect]++;
      if (must_drop[i]) dropped_low[frame.protect]++;
      if (!must_keep[i]) dropped_high[frame.protect]++;

      // Every frame of the port is checked against its verdict
      if (must_drop[i]) begin
        if (frame.captured)
          tb_log::error($sformatf("queues: %s left port %0d, but its class queue was full",
                                  frame.describe(), port));
        frame.may = drop_bit(DROP_QUEUE_FULL);
      end else if (must_keep[i]) frame.may &= ~drop_bit(DROP_QUEUE_FULL);
      else frame.may |= drop_bit(DROP_QUEUE_FULL);
    end
  endfunction
endclass

// Admission and header records of every ingress port, replayed from the accepted beats. Admission
// is exact. Whether an overflow frame takes a lookup slot of its own is not fixed, so the header
// records are replayed both ways, and a frame that overflows in one way only may go either way.
class tb_admission;
  tb_model  model;
  tb_time   time_model;
  tb_rx_mac rx[NUM_PORTS];
  int       places = 8;
  int       records = 4;

  // Cycles from the last beat to the first cycle out of flight: two for a runt, and the hold of
  // eight cycles per port plus eight for every other frame
  int       runt_leave = 2;
  int       hold = 8 * NUM_PORTS + 8;

  // Log the replay of every frame that starts before this cycle
  longint   trace_until = -1;

  // Verdicts
  tb_frame  frames[$];
  bit       refused[$];
  bit       overflow_low[$];
  bit       overflow_high[$];
  longint   slot[$];
  int       refused_count[NUM_PORTS];
  int       overflow_count[NUM_PORTS][2];
  int       either_count[NUM_PORTS];

  // Frames refused one cycle before a place frees, and frames admitted in the first cycle of a
  // free place
  int       refused_at_edge = 0;
  int       admitted_at_edge = 0;

  function new(tb_model model, tb_rx_mac rx[NUM_PORTS]);
    this.model = model;
    this.time_model = model.time_model;
    this.rx = rx;
  endfunction

  // First lookup slot of a port at or after a cycle
  function longint slot_from(int port, longint cycle);
    longint index = cycle - time_model.active_cycle;
    longint ports = longint'(NUM_PORTS);
    longint offset = ((port - index) % ports + ports) % ports;
    return cycle + offset;
  endfunction

  // Cycle in which the beat that completes the key was accepted
  function longint key_cycle(tb_frame frame);
    int beat = (frame.tag_count == 0) ? 1 : 2;
    if (!rx[frame.ingress].early_beats.exists(frame.tag) ||
        rx[frame.ingress].early_beats[frame.tag].size() <= beat) begin
      tb_log::error($sformatf("admission: no record of beat %0d of %s", beat, frame.describe()));
      return frame.last_cycle;
    end
    return rx[frame.ingress].early_beats[frame.tag][beat];
  endfunction

  // Frames of a port before frame i that are in flight in a cycle
  function int held_at(int first, int i, longint cycle);
    int held = 0;
    for (int j = first; j < i; j++) begin
      longint last_in_flight = frames[j].last_cycle +
                               (frames[j].key_complete ? hold : runt_leave) - 1;
      if (!refused[j] && frames[j].first_cycle < cycle && last_in_flight >= cycle) held++;
    end
    return held;
  endfunction

  // Admission of one port in frame order
  function void admit_port(int first);
    for (int i = first; i < frames.size(); i++) begin
      refused[i] = held_at(first, i, frames[i].first_cycle) >= places;
      if (refused[i] && held_at(first, i, frames[i].first_cycle + 1) < places) refused_at_edge++;
      if (!refused[i] && held_at(first, i, frames[i].first_cycle - 1) >= places)
        admitted_at_edge++;
    end
  endfunction

  // Header records of one port. A record is held from the cycle after its key beat to the cycle
  // before its descriptor, and an overflow frame waits from that cycle to its slot.
  function void records_port(int port, int first, bit overflow_takes_slot, ref bit overflow[$]);
    longint previous_slot = -1;
    longint slots[$];
    for (int i = first; i < frames.size(); i++) begin
      tb_frame frame = frames[i];
      longint key;
      int waiting = 0;
      bit overflow_waiting = 0;
      overflow[i] = 0;
      slots.push_back(-1);
      if (refused[i] || !frame.key_complete) continue;
      key = key_cycle(frame);
      for (int j = first; j < i; j++) begin
        longint slot_j = slots[j - first];
        if (slot_j < 0 || key_cycle(frames[j]) + 1 > key) continue;
        if (!overflow[j] && key <= slot_j + 2) waiting++;
        if (overflow[j] && key <= slot_j) overflow_waiting = 1;
      end
      overflow[i] = waiting >= records || overflow_waiting;

      // Every frame starts after the frames before it, an overflow frame taking a slot or not
      if (overflow[i] && !overflow_takes_slot) slots[i - first] = previous_slot + 1;
      else begin
        longint from = (previous_slot >= key + 1) ? previous_slot + 1 : key + 1;
        slots[i - first] = slot_from(port, from);
        previous_slot = slots[i - first];
      end
      if (overflow_takes_slot) slot[i] = slots[i - first];
    end
  endfunction

  // Replay every port, narrow each frame's outcomes to the verdict and check what left
  function void predict();
    frames.delete();
    refused.delete();
    overflow_low.delete();
    overflow_high.delete();
    slot.delete();
    refused_at_edge = 0;
    admitted_at_edge = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int first = frames.size();
      bit taking[$];
      bit passing[$];
      foreach (model.frames[i]) begin
        tb_frame frame = model.frames[i];
        if (frame.epoch == model.epoch && frame.ingress == p && frame.started && frame.done &&
            !frame.aborted) begin
          frames.push_back(frame);
          refused.push_back(0);
          overflow_low.push_back(0);
          overflow_high.push_back(0);
          slot.push_back(-1);
        end
      end
      admit_port(first);
      taking = overflow_low;
      passing = overflow_low;
      records_port(p, first, 0, passing);
      records_port(p, first, 1, taking);
      for (int i = first; i < frames.size(); i++) begin
        overflow_low[i] = taking[i] && passing[i];
        overflow_high[i] = taking[i] || passing[i];
      end
      refused_count[p] = 0;
      overflow_count[p] = '{0, 0};
      either_count[p] = 0;
    end

    foreach (frames[i]) begin
      tb_frame frame = frames[i];
      int port = frame.ingress;
      if (frame.first_cycle < trace_until)
        tb_log::info($sformatf("admission: %s beats %0d to %0d, refused %0d, overflow %0d%0d, slot %0d, %s",
                               frame.describe(), frame.first_cycle, frame.last_cycle, refused[i],
                               overflow_low[i], overflow_high[i], slot[i],
                               frame.captured ? "left" : "missing"));
      if (refused[i]) begin
        if (frame.captured)
          tb_log::error($sformatf("admission: %s left, but it found eight frames in flight",
                                  frame.describe()));
        frame.may = drop_bit(DROP_ADMIT);
        refused_count[port]++;
        continue;
      end
      frame.may &= ~drop_bit(DROP_ADMIT);
      if (overflow_low[i]) begin
        if (frame.captured)
          tb_log::error($sformatf("admission: %s left, but it overflowed the header records",
                                  frame.describe()));
        frame.may = drop_bit(DROP_LOOKUP_MISS);
        overflow_count[port][0]++;
        overflow_count[port][1]++;
      end else if (overflow_high[i]) begin
        frame.may |= drop_bit(DROP_LOOKUP_MISS);
        overflow_count[port][1]++;
        either_count[port]++;
      end else if (frame.hit || !frame.key_complete) frame.may &= ~drop_bit(DROP_LOOKUP_MISS);
    end
  endfunction
endclass
