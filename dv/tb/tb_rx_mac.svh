// RX MAC model

typedef class tb_model;

class tb_rx_mac;
  virtual tb_rx_if vif;
  virtual tb_sys_if sys;
  tb_time   time_model;
  tb_model  model;
  int       port;

  // Line: byte time (2^-40 ns), preamble, SFD and gap in bytes
  tb_time_t byte_time = 40'h51_EB85_1EB9;
  int       overhead = 20;

  // Extra idle cycles inside a frame, per cent of beats after the correctionField
  int       idle_percent = 0;

  // Hold a beat until rx_tready (only for the first access after reset)
  bit       hold_for_ready = 0;

  // Keep sending a frame cut by reset, so its remaining beats arrive as a new frame
  bit       continue_through_reset = 0;

  // Frames sent one beat per cycle, back to back, by tag
  bit       burst_tags[int unsigned];

  // Cycles in which the first three beats of each frame were accepted, by tag
  longint   early_beats[int unsigned][$];

  tb_frame  queue[$];
  tb_frame  current;
  int       beat;
  tb_time_t sfd_time;
  tb_time_t wire_next;
  bit       holding;

  // Statistics
  int       frames_sent = 0;
  int       frames_aborted = 0;
  longint   bytes_sent = 0;
  int       ready_low_beats = 0;

  function new(int port, virtual tb_rx_if vif, virtual tb_sys_if sys, tb_time time_model);
    this.port = port;
    this.vif = vif;
    this.sys = sys;
    this.time_model = time_model;
  endfunction

  function void send(tb_frame frame);
    frame.ingress = port;
    queue.push_back(frame);
  endfunction

  // Send a frame at one beat per cycle, right after the one before it
  function void send_burst(tb_frame frame);
    burst_tags[frame.tag] = 1;
    send(frame);
  endfunction

  function bit burst(tb_frame frame);
    return frame != null && burst_tags.exists(frame.tag);
  endfunction

  function bit busy();
    return current != null || queue.size() != 0;
  endfunction

  function void drive_idle();
    vif.tvalid <= 1'b0;
    vif.tlast <= 1'b0;
    vif.fcs_error <= 1'b0;
    vif.first <= 1'b0;
    vif.tkeep <= '0;
    vif.tdata <= '0;
  endfunction

  function void drive_beat();
    bit [63:0] data = '0;
    bit [7:0] keep = '0;
    int n = current.length();
    for (int i = 0; i < 8; i++)
      if (8 * beat + i < n) begin
        data[8*i+:8] = current.data[8*beat+i];
        keep[i] = 1'b1;
      end
    vif.tvalid <= 1'b1;
    vif.tdata <= data;
    vif.tkeep <= keep;
    vif.tlast <= (8 * beat + 8 >= n);
    vif.fcs_error <= (8 * beat + 8 >= n) && current.fcs_error;
    vif.first <= (beat == 0);
  endfunction

  // Time at which beat b of the current frame has been received from the line
  function tb_time_t beat_ready_time(int b);
    int n = current.length();
    int bytes = (8 * b + 8 < n) ? 8 * b + 8 : n;
    return sfd_time + tb_time_t'(bytes) * byte_time;
  endfunction

  // Frame in progress is lost, and its remaining beats become a frame of their own
  function void split();
    tb_frame rest = new({current.name, "/rest"});
    for (int i = 8 * beat; i < current.length(); i++) rest.data.push_back(current.data[i]);
    rest.fcs_error = current.fcs_error;
    rest.keep_fcs = 1;
    abort();
    rest.ingress = port;
    if (model != null) model.register(rest);
    current = rest;
    beat = 0;
    holding = 1;
    drive_beat();
  endfunction

  // Frame in progress is lost
  function void abort();
    if (current != null) begin
      current.aborted = 1;
      frames_aborted++;
      if (model != null) model.rx_aborted(current);
      current = null;
    end
    holding = 0;
  endfunction

  task run();
    drive_idle();
    wire_next = 0;
    forever begin
      longint cycle;
      tb_time_t next_lt;
      @(posedge sys.clk);
      cycle = sys.cycle;

      // Reset: drop the frame in progress, or hold its next beat as the start of a new one
      if (sys.rst_n !== 1'b1) begin
        if (continue_through_reset && current != null && beat > 0) begin
          split();
          continue;
        end
        if (!(continue_through_reset && holding)) begin
          abort();
          drive_idle();
        end
        wire_next = 0;
        continue;
      end
      if (time_model.checked_reset(cycle) && vif.tvalid === 1'b1 && vif.tready === 1'b1)
        tb_log::error($sformatf("rx%0d: beat accepted during reset in cycle %0d", port, cycle));
      if (time_model.checked_reset(cycle) && vif.tready === 1'b1)
        tb_log::error($sformatf("rx%0d: rx_tready high during reset in cycle %0d", port, cycle));
      if (time_model.in_reset(cycle + 1) && !hold_for_ready &&
          !(continue_through_reset && holding)) begin
        drive_idle();
        continue;
      end

      // Beat of the cycle just ended
      if (vif.tvalid === 1'b1 && current != null) begin
        if (vif.tready === 1'b1) begin
          if (beat == 0) begin
            current.first_cycle = cycle;
            current.arrival_lt = time_model.lt(cycle);
            current.sfd = vif.sfd_ts;
            current.started = 1;
            if (model != null) model.rx_first(current);
          end
          holding = 0;
          if (beat < 3) early_beats[current.tag].push_back(cycle);
          beat++;
          if (8 * beat >= current.length()) begin
            current.last_cycle = cycle;
            current.tail_lt = time_model.lt(cycle);
            current.done = 1;
            frames_sent++;
            bytes_sent += current.length();
            if (model != null) model.rx_tail(current);
            current = null;
          end
        end else begin
          ready_low_beats++;
          if (!time_model.in_reset(cycle))
            tb_log::error($sformatf("rx%0d: rx_tready low out of reset in cycle %0d", port, cycle));
          holding = 1;
        end
      end
      if (holding) continue;

      // Next frame
      next_lt = time_model.lt(cycle + 1);
      if (current == null && queue.size() != 0) begin
        tb_frame frame = queue[0];
        tb_time_t start = wire_next;
        if (frame.start_at > start) start = frame.start_at;
        if (next_lt >= start + tb_time_t'(8) * byte_time || hold_for_ready ||
            (burst(frame) && next_lt >= frame.start_at)) begin
          void'(queue.pop_front());
          current = frame;
          beat = 0;

          // A line idle for longer than a cycle starts the frame so that its first beat is due now
          sfd_time = start;
          if (next_lt >= start + tb_time_t'(8) * byte_time + time_model.period())
            sfd_time = next_lt - tb_time_t'(8) * byte_time;
          wire_next = sfd_time + tb_time_t'(frame.length() + overhead) * byte_time;

          // A burst frame leaves the line free for whatever follows it
          if (burst(frame)) wire_next = next_lt;
        end
      end

      // Present the next beat once the line has delivered it
      if (current != null && (next_lt >= beat_ready_time(beat) || hold_for_ready || burst(current)))
      begin
        if (beat >= 5 && idle_percent > 0 && $urandom_range(99) < idle_percent) drive_idle();
        else drive_beat();
      end else drive_idle();
    end
  endtask
endclass
