// Frame templates written by the frame generator

class tb_library;
  tb_frame templates[$];

  // Header word: magic, flags, tags, PTP type, DA index, tag offset, length
  function void add(const ref bit [63:0] words[$]);
    int at = 0;
    templates.delete();
    while (at < words.size() && words[at][63:56] == 8'hF5) begin
      bit [63:0] header = words[at];
      int length = header[15:0];
      tb_frame frame = new();
      frame.fcs_error = header[48];
      frame.outer_ad = header[49];
      frame.tags = header[47:44];
      frame.ptp_type = header[43:40];
      frame.da_index = header[39:32];
      frame.tag_offset = (header[31:16] == 16'hFFFF) ? -1 : int'(header[31:16]);
      at++;
      for (int i = 0; i < length; i++) frame.data.push_back(words[at+i/8][8*(i%8)+:8]);
      at += (length + 7) / 8;
      frame.name = $sformatf("t%0d/%s%0d/%0dB", frame.tags, ptp_name(frame.ptp_type),
                             frame.da_index, length);
      templates.push_back(frame);
    end
    tb_log::info($sformatf("frame library: %0d templates", templates.size()));
  endfunction

  static function string ptp_name(int ptp_type);
    case (ptp_type)
      0: return "eth";
      1: return "sync";
      2: return "dreq";
      3: return "preq";
      4: return "presp";
      default: return $sformatf("ptp%0d_", ptp_type - 1);
    endcase
  endfunction

  // Every template must carry a good FCS, unless it is marked bad
  function void self_check();
    foreach (templates[i]) begin
      if (templates[i].fcs_good() == templates[i].fcs_error)
        tb_log::error($sformatf("frame library: template %0d (%s) FCS does not match its flag", i,
                                templates[i].name));
    end
  endfunction

  // Copy of the first template with these attributes
  function tb_frame get(int tags, int ptp_type, int length, int da_index = 0, bit outer_ad = 0,
                        bit bad = 0);
    foreach (templates[i]) begin
      tb_frame t = templates[i];
      if (t.tags == tags && t.ptp_type == ptp_type && t.length() == length &&
          t.da_index == da_index && t.outer_ad == outer_ad && t.fcs_error == bad)
        return t.copy();
    end
    $fatal(1, "frame library: no template tags %0d ptp %0d length %0d da %0d ad %0d bad %0d",
           tags, ptp_type, length, da_index, outer_ad, bad);
    return null;
  endfunction

  function bit has(int tags, int ptp_type, int length, int da_index = 0, bit outer_ad = 0);
    foreach (templates[i])
      if (templates[i].tags == tags && templates[i].ptp_type == ptp_type &&
          templates[i].length() == length && templates[i].da_index == da_index &&
          templates[i].outer_ad == outer_ad && !templates[i].fcs_error)
        return 1;
    return 0;
  endfunction

  // Copy of a random good template
  function tb_frame pick(bit ptp_allowed = 1);
    int index;
    do index = $urandom_range(templates.size() - 1);
    while (templates[index].fcs_error || (!ptp_allowed && templates[index].ptp_type != 0));
    return templates[index].copy();
  endfunction
endclass
