// Programmed configuration as the model sees it

class tb_port_cfg;
  bit              enable = 1;
  bit [39:0]       byte_time = 40'h51_EB85_1EB9;
  int              overhead = 20;
  latency_t        ingress_latency = 0;
  latency_t        egress_latency = 0;
endclass

class tb_flow_cfg;
  bit          valid;
  int          ingress;
  bit [47:0]   da;
  int          vid;
  int          ethertype;
  int          egress;
  int          traffic_class;
  fwd_mode_e   mode;
  int          max_len;
endclass

class tb_cfg;
  tb_port_cfg  port[NUM_PORTS];
  tb_flow_cfg  flow[NUM_FLOWS];
  bit          class_protect[NUM_CLASSES];
  bit          class_cut_through[NUM_CLASSES];
  latency_t    ct_latency;
  latency_t    sf_latency;
  latency_t    min_latency;
  latency_t    ptp_margin;
  latency_t    guard_band;
  int          protected_reserve;
  bit [63:0]   period_incr;
  bit signed [31:0] freq_word;

  // Rate-bit slack and tap readers, which have no register
  int          ct_lag_slack_bytes = 640;
  int          ct_lead_slack_bytes = 128;
  int          tap_readers = TAP_READERS;

  function new();
    foreach (port[p]) port[p] = new();
    foreach (flow[i]) flow[i] = new();
    set_reset_values();
  endfunction

  // Register reset values
  function void set_reset_values();
    foreach (port[p]) begin
      port[p].enable = 1;
      port[p].byte_time = 40'h51_EB85_1EB9;
      port[p].overhead = 20;
      port[p].ingress_latency = 0;
      port[p].egress_latency = 0;
    end
    foreach (flow[i]) flow[i].valid = 0;
    foreach (class_protect[c]) begin
      class_protect[c] = 0;
      class_cut_through[c] = 0;
    end
    period_incr = 64'h2_5A5A_5A5A;
    freq_word = 0;
    ct_latency = 32'h0036_1B58;
    sf_latency = 32'h00C0_0000;
    min_latency = 32'h0060_0000;
    ptp_margin = 32'h0002_0000;
    guard_band = 0;
    // Reset reserve: a quarter of the cells, at most 64
    protected_reserve = (NUM_CELLS / 4 < 64) ? NUM_CELLS / 4 : 64;
  endfunction

  // Effective increment at 2^-40 ns: M x 2^8 + floor((M x F + 2^31) / 2^32)
  function bit [63:0] effective_incr();
    logic signed [127:0] product = $signed({64'h0, period_incr}) * 128'(freq_word);
    return (period_incr << 8) + 64'((product + (128'sd1 <<< 31)) >>> 32);
  endfunction

  // Byte time scaled by the frequency word and its headroom: B + ceil(B x (F + 2^29) / 2^40)
  function bit [39:0] scaled_byte_time(int p);
    logic signed [127:0] product;
    logic signed [127:0] value;
    product = $signed({88'h0, port[p].byte_time}) * (128'(freq_word) + (128'sd1 <<< 29));
    value = $signed({88'h0, port[p].byte_time}) + ((product + (128'sd1 <<< 40) - 1) >>> 40);
    if (value > 128'sh00FF_FFFF_FFFF) return 40'hFF_FFFF_FFFF;
    return 40'(value);
  endfunction

  function tb_time_t duration(int p, int length);
    return tb_time_t'(length + port[p].overhead) * tb_time_t'(scaled_byte_time(p));
  endfunction

  // Flow rate bit from the byte times of its ports
  function bit rate_ok(int i);
    longint unsigned ingress_bt = scaled_byte_time(flow[i].ingress);
    longint unsigned egress_bt = scaled_byte_time(flow[i].egress);
    if (flow[i].egress >= NUM_PORTS) return 0;
    if (egress_bt == ingress_bt) return 1;
    if (egress_bt > ingress_bt)
      return longint'(flow[i].max_len) * (egress_bt - ingress_bt) <=
             longint'(ct_lag_slack_bytes) * egress_bt;
    return longint'(flow[i].max_len) * (ingress_bt - egress_bt) <=
           longint'(ct_lead_slack_bytes) * ingress_bt;
  endfunction

  // Find the flow of a key
  function int lookup(int ingress, bit [47:0] da, int vid, int ethertype);
    foreach (flow[i])
      if (flow[i].valid && flow[i].ingress == ingress && flow[i].da == da && flow[i].vid == vid &&
          flow[i].ethertype == ethertype)
        return i;
    return -1;
  endfunction
endclass
