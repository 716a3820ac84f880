// Frame transaction

// Outcome bits of a frame
localparam int unsigned MAY_SF = 0;
localparam int unsigned MAY_CT = 1;
localparam int unsigned MAY_CT_STOMP = 2;
localparam int unsigned MAY_DROP = 8;

typedef bit [31:0] tb_outcomes_t;

function automatic tb_outcomes_t drop_bit(tb_drop_e reason);
  return tb_outcomes_t'(1) << (MAY_DROP + int'(reason));
endfunction

class tb_frame;
  // Content
  int unsigned        tag;
  byte unsigned       data[$];
  bit                 fcs_error;
  int                 tag_offset = -1;
  string              name;

  // Template attributes
  int                 tags;
  int                 ptp_type;
  bit                 outer_ad;
  int                 da_index;

  // Send request
  int                 ingress;
  tb_time_t           start_at;
  bit                 keep_fcs;

  // Ingress record
  bit                 started;
  bit                 done;
  bit                 aborted;
  longint             first_cycle;
  longint             last_cycle;
  tb_time_t           arrival_lt;
  tb_time_t           tail_lt;
  ts_t                sfd;
  int                 epoch;
  int                 send_index;
  int                 flow_position;

  // Classification by the model
  bit                 key_complete;
  bit                 hit;
  int                 flow;
  int                 egress;
  int                 traffic_class;
  fwd_mode_e          mode;
  int                 max_len;
  bit                 protect;
  bit                 ptp_event;
  int                 corr_offset;
  int                 tag_count;
  int                 vid;
  int                 ethertype;
  bit                 ct_offer;
  tb_ct_e             ct_expect;
  string              ct_reason;
  tb_outcomes_t       may;
  tb_drop_e           sf_drop;

  // Result
  bit                 captured;
  bit                 was_ct;
  bit                 resolved;
  tb_drop_e           drop_seen;
  longint             tx_present_cycle;
  longint             tx_accept_cycle;
  tb_time_t           tx_present_lt;
  tb_time_t           booking_end;
  bit                 booked;
  bit                 late;

  function new(string name = "frame");
    this.name = name;
  endfunction

  function int length();
    return data.size();
  endfunction

  function tb_frame copy();
    tb_frame other = new(name);
    other.data = data;
    other.fcs_error = fcs_error;
    other.tag_offset = tag_offset;
    other.tags = tags;
    other.ptp_type = ptp_type;
    other.outer_ad = outer_ad;
    other.da_index = da_index;
    other.keep_fcs = keep_fcs;
    return other;
  endfunction

  // Write the FCS, inverted when the frame is meant to carry an FCS error
  function void refresh_fcs();
    bit [31:0] value;
    int n = data.size();
    if (n < 5 || keep_fcs) return;
    value = tb_crc::crc(data, 0, n - 4);
    if (fcs_error) value = ~value;
    for (int i = 0; i < 4; i++) data[n-4+i] = value[8*i+:8];
  endfunction

  function bit fcs_good();
    bit [31:0] value;
    int n = data.size();
    if (n < 5) return 0;
    value = tb_crc::crc(data, 0, n - 4);
    for (int i = 0; i < 4; i++) if (data[n-4+i] != value[8*i+:8]) return 0;
    return 1;
  endfunction

  // Stamp the identity tag, big-endian, and fix the FCS
  function void set_tag(int unsigned value);
    tag = value;
    if (tag_offset >= 0 && tag_offset + 4 <= data.size() - 4)
      for (int i = 0; i < 4; i++) data[tag_offset+i] = value[8*(3-i)+:8];
    refresh_fcs();
  endfunction

  // Cut or pad to a new length before the FCS is written
  function void resize(int new_length);
    while (data.size() > new_length) void'(data.pop_back());
    while (data.size() < new_length) data.push_back(8'(data.size()));
    refresh_fcs();
  endfunction

  function bit [47:0] da();
    bit [47:0] value;
    for (int i = 0; i < 6; i++) value[8*(5-i)+:8] = (i < data.size()) ? data[i] : 8'h00;
    return value;
  endfunction

  function string describe();
    return $sformatf("%s tag %08h in %0d len %0d", name, tag, ingress, data.size());
  endfunction
endclass

// Parse the L2 header of any byte queue: tag count, VID, EtherType and header length
class tb_parse;
  bit complete;
  int tag_count;
  int vid;
  int ethertype;
  int header_length;

  function new(const ref byte unsigned data[$]);
    int type_at = 12;
    int value;
    complete = 0;
    tag_count = 0;
    vid = 0;
    ethertype = -1;
    header_length = 14;
    if (data.size() < 14) return;
    value = {data[12], data[13]};
    if (value == 16'h8100 || value == 16'h88A8) begin
      if (data.size() < 18) return;
      vid = {data[14][3:0], data[15]};
      tag_count = 1;
      type_at = 16;
      value = {data[16], data[17]};
      if (value == 16'h8100) begin
        if (data.size() < 22) return;
        tag_count = 2;
        type_at = 20;
        value = {data[20], data[21]};
      end
    end
    ethertype = value;
    header_length = type_at + 2;
    complete = 1;
  endfunction
endclass
