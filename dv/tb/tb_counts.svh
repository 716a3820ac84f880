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
