// TX MAC model

typedef class tb_scoreboard;
typedef class tb_model;

// One frame as seen on TX
class tb_capture;
  int           egress;
  byte unsigned data[$];
  longint       present_cycle;
  longint       accept_cycle;
  tb_time_t     present_lt;
  tb_time_t     accept_lt;
  bit           met_busy_mac;
  int           underruns;
  longint       beat_cycle[$];

  // Frame that the scoreboard matched, and the LT at which the wire frees after it
  tb_frame      frame;
  tb_time_t     wire_end;
  bit           ptp_event;
endclass

class tb_tx_mac;
  virtual tb_tx_if  vif;
  virtual tb_sys_if sys;
  tb_time           time_model;
  tb_scoreboard     scoreboard;
  int               port;

  // Paced at line rate, or ready in every cycle. The byte time is that of the MAC's own line clock
  // at a frequency word of zero, and the wire follows the frequency word in effect.
  bit               every_cycle = 0;
  tb_time_t         byte_time = 40'h51_EB85_1EB9;
  int               overhead = 20;

  // Booked slots against the wire, checked when a model is attached
  tb_model          model;
  int               slots_checked = 0;
  int               short_slots = 0;
  tb_time_t         slot_spare_min = '1;
  int               events = 0;
  int               busy_events = 0;
  int               chained_starts = 0;
  int               overlaps = 0;
  bit               previous_on_time = 0;
  longint           chained_cycle[$];

  // Stall: tready held low in cycles [stall_from, stall_until), whatever the line state
  longint           stall_from = -1;
  longint           stall_until = -1;
  int               stall_cycles = 0;

  // Frame being captured
  tb_capture        current;
  int               beats;
  tb_time_t         frame_start;
  tb_time_t         wire_free;
  bit               pending_valid;
  bit [63:0]        pending_data;
  bit [7:0]         pending_keep;
  bit               pending_last;

  // Statistics
  int               frames = 0;
  longint           bytes = 0;
  int               underruns = 0;
  int               busy_starts = 0;

  function new(int port, virtual tb_tx_if vif, virtual tb_sys_if sys, tb_time time_model);
    this.port = port;
    this.vif = vif;
    this.sys = sys;
    this.time_model = time_model;
  endfunction

  function bit stalled(longint cycle);
    return cycle >= stall_from && cycle < stall_until;
  endfunction

  // Frame caught in a stall
  function bit met_stall();
    return current != null && current.present_cycle < stall_until && sys.cycle >= stall_from;
  endfunction

  // Hold tready low for a number of cycles from a given cycle on
  function void stall(longint from, longint cycles);
    stall_from = from;
    stall_until = from + cycles;
  endfunction

  // LT at which a number of bytes from the start of the frame have left
  function tb_time_t wire_after(int count);
    return time_model.wire_end(frame_start, tb_time_t'(count) * byte_time);
  endfunction

  // Whether beat index b may be taken in a cycle with the given LT
  function bit can_accept(tb_time_t lt);
    if (every_cycle) return 1;
    if (current == null || beats == 0) return lt + time_model.period() >= wire_free;
    return lt >= wire_after(8 * (beats - 1));
  endfunction

  // Whether a frame is a PTP event message
  static function bit is_event(const ref byte unsigned data[$]);
    tb_parse header = new(data);
    return header.complete && header.ethertype == 16'h88F7 &&
           data.size() > header.header_length && data[header.header_length][3:0] <= 3;
  endfunction

  // Compare the booked slot of a frame with its wire time. The slot takes the scaled byte time of
  // the cycle in which the calendar took the request, which lies between the header or tail and
  // the launch, so the shortest value of that span is used.
  function void check_slot(tb_capture capture);
    tb_frame frame = capture.frame;
    int booked = frame.was_ct ? frame.max_len : frame.length();
    longint from = frame.was_ct ? frame.first_cycle : frame.last_cycle;
    tb_time_t slot;
    tb_time_t on_wire = capture.wire_end - capture.accept_lt;
    if (!frame.done && !frame.was_ct) return;
    slot = tb_time_t'(booked + model.cfg.port[port].overhead) *
           tb_time_t'(model.scaled_min(port, from, capture.accept_cycle));
    slots_checked++;
    if (slot < on_wire) begin
      short_slots++;
      tb_log::error($sformatf("tx%0d: %s booked for %s, shorter than its %s on the wire", port,
                              frame.describe(), tb_time::show(slot), tb_time::show(on_wire)));
    end else if (slot - on_wire < slot_spare_min) slot_spare_min = slot - on_wire;
  endfunction

  task run();
    vif.tready <= 1'b0;
    wire_free = 0;
    forever begin
      longint cycle;
      tb_time_t lt;
      @(posedge sys.clk);
      cycle = sys.cycle;
      lt = time_model.lt(cycle);

      // Reset: nothing may leave, a partial frame is lost
      if (sys.rst_n !== 1'b1 || time_model.in_reset(cycle)) begin
        if (vif.tvalid === 1'b1 && time_model.checked_reset(cycle))
          tb_log::error($sformatf("tx%0d: tx_tvalid high during reset in cycle %0d", port, cycle));
        current = null;
        pending_valid = 0;
        wire_free = 0;
        previous_on_time = 0;
        vif.tready <= !time_model.in_reset(cycle + 1) && sys.rst_n === 1'b1;
        continue;
      end

      // Stable while stalled
      if (pending_valid) begin
        if (vif.tvalid !== 1'b1)
          tb_log::error($sformatf("tx%0d: tx_tvalid dropped while stalled in cycle %0d", port,
                                  cycle));
        else if (vif.tdata !== pending_data || vif.tkeep !== pending_keep ||
                 vif.tlast !== pending_last)
          tb_log::error($sformatf("tx%0d: beat changed while stalled in cycle %0d", port, cycle));
      end

      if (vif.tvalid === 1'b1) begin
        // Start of a frame
        if (current == null) begin
          current = new();
          current.egress = port;
          current.present_cycle = cycle;
          current.present_lt = lt;
          beats = 0;

          // A frame presented more than a period before the wire frees proves that the booking
          // before it was shorter than its frame on the wire, or that frame launched late
          if (model != null && !every_cycle && !stalled(cycle) && previous_on_time &&
              lt + time_model.period() + tb_time::BT_UNIT < wire_free) begin
            overlaps++;
            tb_log::error($sformatf("tx%0d: frame presented at %s in cycle %0d, the wire is busy until %s",
                                    port, tb_time::show(lt), cycle, tb_time::show(wire_free)));
          end
        end
        if (!pending_valid) current.beat_cycle.push_back(cycle);

        if (vif.tready === 1'b1) begin
          bit [7:0] keep = vif.tkeep;
          int count = 0;
          if (beats == 0) begin
            current.accept_cycle = cycle;
            current.accept_lt = lt;
            current.met_busy_mac = !every_cycle && (lt < wire_free);
            previous_on_time = cycle == current.present_cycle && !met_stall();
            if (!every_cycle && wire_free != 0 && lt < wire_free + 2 * time_model.period()) begin
              chained_starts++;
              chained_cycle.push_back(cycle);
            end
            frame_start = lt;
          end else if (!every_cycle && !met_stall() &&
                       lt > wire_after(8 * beats + 8) + time_model.period()) begin
            current.underruns++;
            underruns++;
          end

          // Contiguous keep, full except on the last beat
          while (count < 8 && keep[count]) count++;
          if (count == 0 || (keep >> count) != 0)
            tb_log::error($sformatf("tx%0d: tkeep %02h not contiguous in cycle %0d", port, keep,
                                    cycle));
          if (vif.tlast !== 1'b1 && keep != 8'hFF)
            tb_log::error($sformatf("tx%0d: tkeep %02h on a beat that is not last", port, keep));
          for (int i = 0; i < count; i++) current.data.push_back(vif.tdata[8*i+:8]);
          beats++;
          pending_valid = 0;

          if (vif.tlast === 1'b1) begin
            wire_free = wire_after(current.data.size() + overhead);
            current.wire_end = wire_free;
            current.ptp_event = is_event(current.data);
            frames++;
            bytes += current.data.size();
            if (current.met_busy_mac) busy_starts++;
            if (current.ptp_event) events++;

            // A PTP event frame must find the wire idle, or its SFD leaves late
            if (current.ptp_event && current.met_busy_mac) busy_events++;
            if (scoreboard != null) begin
              current.frame = scoreboard.identify(current);
              scoreboard.tx_frame(current);
            end
            if (model != null && current.frame != null) check_slot(current);
            current = null;
          end
        end else begin
          pending_valid = 1;
          pending_data = vif.tdata;
          pending_keep = vif.tkeep;
          pending_last = vif.tlast;
        end
      end else pending_valid = 0;
      if (stalled(cycle)) stall_cycles++;

      vif.tready <= can_accept(time_model.lt(cycle + 1)) && !stalled(cycle + 1);
    end
  endtask
endclass
