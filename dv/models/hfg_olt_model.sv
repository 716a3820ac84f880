// Behavioral OLT model
module hfg_olt_model
  import hfg_pkg::*;
#(
    // Upstream byte time at 2^-16 ns (0.32 ns for 25 Gb/s, rounded up)
    parameter int unsigned BYTE_TIME = 20972,
    // Preamble, SFD and inter-frame gap in bytes
    parameter int unsigned OVERHEAD_BYTES = 20
) (
    input logic clk,
    input logic rst_n,

    // Grant requests from the scheduler
    input  logic       pon_req_valid,
    output logic       pon_req_ready,
    input  grant_req_t pon_req,

    // LT as the MACs see it
    input ts_t mac_lt,

    // PON RX toward the block
    output logic              rx_tvalid,
    input  logic              rx_tready,
    output logic [BEAT_W-1:0] rx_tdata,
    output logic [KEEP_W-1:0] rx_tkeep,
    output logic              rx_tlast,
    output logic              rx_fcs_error,
    output ts_t               rx_sfd_ts
);

  typedef logic [TS_NS_W+TS_FRAC_W-1:0] ts_bits_t;

  // One accepted grant request
  typedef struct {
    grant_req_t      request;
    ts_t             accepted_at;
    longint unsigned cycle;
  } grant_record_t;

  // One upstream frame waiting for a grant of its allocation ID
  typedef struct {
    int unsigned  alloc_id;
    byte unsigned data[$];
    bit           fcs_error;
  } frame_t;

  // One frame put on RX
  typedef struct {
    int unsigned alloc_id;
    int unsigned length;
    ts_t         burst_start;
    ts_t         sfd;
  } sent_record_t;

  // Backpressure: ready with this percentage, and not at all while a stall or a hold runs
  int unsigned ready_percent = 100;
  int unsigned stall_left = 0;
  bit hold_active = 1'b0;
  ts_bits_t hold_time = '0;
  bit bursts_enabled = 1'b0;
  longint unsigned cycle = 0;

  grant_record_t grants[$];
  frame_t frames[$];
  sent_record_t sent[$];

  // Bursts granted and not yet sent
  grant_req_t bursts[$];

  // Frame on RX: bytes, position and pacing
  frame_t current;
  bit current_active = 1'b0;
  int unsigned current_position = 0;
  ts_bits_t current_start = '0;
  ts_bits_t line_free = '0;
  bit line_busy = 1'b0;
  grant_req_t current_burst;
  int unsigned burst_bytes_left = 0;
  bit burst_active = 1'b0;

  // Set the backpressure
  function automatic void set_ready_percent(int unsigned percent);
    ready_percent = percent;
  endfunction

  function automatic void stall(int unsigned cycles);
    stall_left = cycles;
  endfunction

  // Hold ready low until LT reaches a time, or stop holding
  function automatic void hold_until(ts_t release_time);
    hold_time   = release_time;
    hold_active = 1'b1;
  endfunction

  function automatic void release_hold();
    hold_active = 1'b0;
  endfunction

  // Send frames in granted bursts from now on
  function automatic void enable_bursts(bit enable);
    bursts_enabled = enable;
  endfunction

  // Queue one frame for the next grant of its allocation ID
  function automatic void push_frame(int unsigned alloc_id, byte unsigned data[$], bit fcs_error);
    frame_t frame;
    frame.alloc_id = alloc_id;
    frame.data = data;
    frame.fcs_error = fcs_error;
    frames.push_back(frame);
  endfunction

  function automatic int unsigned frames_waiting();
    return frames.size();
  endfunction

  // Wrap-aware order of two timestamps
  function automatic bit ts_before(ts_bits_t a, ts_bits_t b);
    ts_bits_t difference;
    difference = a - b;
    return difference[TS_NS_W+TS_FRAC_W-1];
  endfunction

  // Take the first queued frame of an allocation ID that fits the bytes left
  function automatic bit take_frame(int unsigned alloc_id, int unsigned bytes_left,
                                    output frame_t frame);
    for (int index = 0; index < frames.size(); index++) begin
      if (frames[index].alloc_id == alloc_id) begin
        if (frames[index].data.size() + OVERHEAD_BYTES > bytes_left) begin
          return 1'b0;
        end
        frame = frames[index];
        frames.delete(index);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Earliest granted burst
  function automatic int earliest_burst();
    int best;
    best = -1;
    for (int index = 0; index < bursts.size(); index++) begin
      if (best < 0 || ts_before(bursts[index].start, bursts[best].start)) begin
        best = index;
      end
    end
    return best;
  endfunction

  // Drive ready for the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pon_req_ready <= 1'b0;
      stall_left = 0;
    end else begin
      if (stall_left > 0) begin
        stall_left--;
        pon_req_ready <= 1'b0;
      end else if (hold_active && ts_before(mac_lt, hold_time)) begin
        pon_req_ready <= 1'b0;
      end else begin
        pon_req_ready <= ($urandom_range(99) < ready_percent);
      end
    end
  end

  // Record grants and keep the bursts to send
  always @(posedge clk) begin
    cycle++;
    if (rst_n && pon_req_valid && pon_req_ready) begin
      grant_record_t record;
      record.request = pon_req;
      record.accepted_at = mac_lt;
      record.cycle = cycle;
      grants.push_back(record);
      if (bursts_enabled) begin
        bursts.push_back(pon_req);
      end
    end
  end

  // Put bursts on RX at their start, frames paced at the line rate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_tvalid <= 1'b0;
      rx_tdata <= '0;
      rx_tkeep <= '0;
      rx_tlast <= 1'b0;
      rx_fcs_error <= 1'b0;
      rx_sfd_ts <= '0;
      current_active = 1'b0;
      burst_active = 1'b0;
      line_busy = 1'b0;
      bursts.delete();
    end else if (!(rx_tvalid && !rx_tready)) begin
      rx_tvalid <= 1'b0;
      rx_tlast  <= 1'b0;

      // The line is idle once the last frame and its gap have passed
      if (line_busy && !ts_before(mac_lt, line_free)) begin
        line_busy = 1'b0;
      end

      // Open the earliest burst once its start is reached
      if (!burst_active && !current_active) begin
        int best;
        best = earliest_burst();
        if (best >= 0 && !ts_before(mac_lt, bursts[best].start)) begin
          current_burst = bursts[best];
          bursts.delete(best);
          burst_active = 1'b1;
          burst_bytes_left = current_burst.bytes;
          if (!line_busy) begin
            line_free = current_burst.start;
          end
        end
      end

      // Start the next frame that fits, or close the burst
      if (burst_active && !current_active) begin
        if (take_frame(current_burst.alloc_id, burst_bytes_left, current)) begin
          current_active = 1'b1;
          current_position = 0;
          current_start = line_free;
          burst_bytes_left -= current.data.size() + OVERHEAD_BYTES;
          line_free = current_start + ts_bits_t'((current.data.size() + OVERHEAD_BYTES) * BYTE_TIME);
          line_busy = 1'b1;
        end else begin
          burst_active = 1'b0;
        end
      end

      // Present the next beat no earlier than its time on the line
      if (current_active && !ts_before(
              mac_lt, current_start + ts_bits_t'(current_position * BYTE_TIME)
          )) begin
        logic [BEAT_W-1:0] data;
        logic [KEEP_W-1:0] keep;
        int unsigned count;
        count = current.data.size() - current_position;
        if (count > BEAT_BYTES) begin
          count = BEAT_BYTES;
        end
        data = '0;
        keep = '0;
        for (int unsigned lane = 0; lane < count; lane++) begin
          data[8*lane+:8] = current.data[current_position+lane];
          keep[lane] = 1'b1;
        end
        if (current_position == 0) begin
          rx_sfd_ts <= mac_lt;
          sent.push_back('{alloc_id: current.alloc_id, length: current.data.size(),
                         burst_start: current_burst.start, sfd: mac_lt});
        end
        current_position += count;
        rx_tvalid <= 1'b1;
        rx_tdata <= data;
        rx_tkeep <= keep;
        rx_tlast <= (current_position == current.data.size());
        rx_fcs_error <= current.fcs_error && (current_position == current.data.size());
        if (current_position == current.data.size()) begin
          current_active = 1'b0;
        end
      end
    end
  end

endmodule
