  // The mCRC of a non-final mPacket is the CRC-32 of every frame byte sent so far, ending with
  // this mPacket, with x15 to x0 inverted (IEEE Std 802.3, MAC Merge sublayer clause). Those
  // terms are the last two bytes on the wire, hence the mask on bytes 2 and 3.
  localparam bit [31:0] MCrcMask = 32'hFFFF_0000;
  localparam int MergeCutBytes = 1536;

  function automatic bit [31:0] crc32_step(bit [31:0] crc, byte unsigned value);
    crc ^= 32'(value);
    for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    return crc;
  endfunction

  function automatic bit [31:0] crc32_of(const ref bytes_t data, input int from, input int to,
                                         input bit [31:0] crc = 32'hFFFF_FFFF);
    for (int i = from; i < to; i++) crc = crc32_step(crc, data[i]);
    return crc;
  endfunction

  // check word as sent, first byte in bits 7:0
  function automatic bit [31:0] check_word(const ref bytes_t data, input int at);
    return {data[at+3], data[at+2], data[at+1], data[at]};
  endfunction

  function automatic void put_word(ref bytes_t data, input bit [31:0] word);
    for (int n = 0; n < 4; n++) data.push_back(word[8*n+:8]);
  endfunction

  function automatic bit fcs_ok_bytes(const ref bytes_t data);
    int n = data.size();
    if (n < 4) return 0;
    return check_word(data, n - 4) == ~crc32_of(data, 0, n - 4);
  endfunction

  function automatic int frag_index(byte unsigned code);
    for (int n = 0; n < 4; n++) if (code == FragCount[n]) return n;
    return -1;
  endfunction

  function automatic int smd_start_index(byte unsigned code);
    for (int n = 0; n < 4; n++) if (code == SmdStart[n]) return n;
    return -1;
  endfunction

  function automatic int smd_cont_index(byte unsigned code);
    for (int n = 0; n < 4; n++) if (code == SmdCont[n]) return n;
    return -1;
  endfunction

  // One mPacket from its SMD on. Every mPacket has eight octets ahead of its data. A continuation
  // has a 6-octet preamble, SMD-C and the fragment count, and the others a 7-octet preamble and
  // the SMD. The line drivers place the code by that rule.
  class mm_packet;
    byte unsigned smd;
    bytes_t data;  // the fragment count byte of SMD-C first, the check word last

    function new(byte unsigned smd);
      this.smd = smd;
    endfunction
  endclass

  // splits frames into mPackets for the receive drivers
  class mm_encoder;
    int frame_count;

    function mm_packet verify_packet(bit respond);
      mm_packet m = new(respond ? SmdRespond : SmdVerify);
      bit [31:0] crc;
      repeat (60) m.data.push_back(8'h00);
      crc = crc32_of(m.data, 0, 60);
      put_word(m.data, ~crc ^ MCrcMask);
      return m;
    endfunction

    // cuts are the frame byte offsets where an mPacket ends, ascending, each below the FCS
    function void split(bytes_t frame, int cuts[$], ref mm_packet out[$]);
      bit [31:0] crc = 32'hFFFF_FFFF;
      int from = 0;
      for (int k = 0; k <= cuts.size(); k++) begin
        mm_packet m;
        int to = k < cuts.size() ? cuts[k] : frame.size();
        if (k == 0) begin
          m = new(SmdStart[frame_count]);
        end else begin
          m = new(SmdCont[frame_count]);
          m.data.push_back(FragCount[(k-1)%4]);
        end
        for (int i = from; i < to; i++) begin
          m.data.push_back(frame[i]);
          crc = crc32_step(crc, frame[i]);
        end
        if (k < cuts.size()) put_word(m.data, ~crc ^ MCrcMask);
        out.push_back(m);
        from = to;
      end
      frame_count = (frame_count + 1) % 4;
    endfunction

    // the end of an abandoned frame: the next fragment count, no frame bytes, and the mCRC over
    // the bytes already sent complemented
    function mm_packet errored_final(byte unsigned smd, int fragment, bytes_t sent);
      mm_packet m = new(smd);
      m.data.push_back(FragCount[fragment%4]);
      put_word(m.data, crc32_of(sent, 0, sent.size()) ^ MCrcMask);
      return m;
    endfunction
  endclass

  // MAC merge receive rules on the frames of a line monitor. Complete frames go on to the inner
  // sink as express frames, and partial frames that are discarded go on with an error mark, as
  // the receiver of the switch hands them to the core.
  class mm_decoder extends frame_sink;
    frame_sink inner;
    int port;
    bit transmit;  // the wire is driven by the switch, so every violation is an error
    int min_fragment = 64;  // 64 * (1 + add_frag_size)
    bit pass_errors = 1;
    // end a received frame on the stream at the cut, as the receive MAC does behind the merge
    bit cut_at_limit;

    // the frame in assembly
    bit assembling;
    int expected;
    bytes_t assembled;
    bit [31:0] crc;
    int pieces;
    tb_frame first;
    bit cut_sent;  // the frame in assembly already ended on the stream at the cut

    int next_frame_count = -1;

    // receive counters of the specification
    int assembly_errors;
    int smd_errors;
    int reassembled;
    int fragments_received;
    int fcs_errors;

    // what was seen on the wire
    int express;
    int preemptable;
    int preempted;
    int completed;  // preemptable frames that ended with their FCS, in one mPacket or several
    int fragments;
    int errored_finals;
    int verifies;
    int responds;
    int bad_checks;
    realtime verify_times[$];
    realtime respond_times[$];
    int violations;
    string first_violation;

    // the SMD-S and SMD-C mPackets seen, with the class of the frame each one carries
    bit keep_packets;
    realtime packet_start[$];
    realtime packet_end[$];
    int packet_class[$];
    bit packet_first[$];
    bit packet_errored_final[$];

    function new(frame_sink inner, int port, bit transmit);
      this.inner = inner;
      this.port = port;
      this.transmit = transmit;
    endfunction

    function void violation(string what);
      violations++;
      if (violations == 1) first_violation = $sformatf("port %0d: %s", port, what);
      if (violations <= 10) $display("[%0t] MAC merge port %0d: %s", $realtime, port, what);
    endfunction

    function void forward(tb_frame f, bytes_t data, bit err, bit cut = 0);
      tb_frame out = new();
      out.data = data;
      out.port = port;
      out.start_lane = f.start_lane;
      out.gap_before = f.gap_before;
      out.err = err;
      out.cut = cut;
      out.wire_len = data.size();
      out.t_start = f.t_start;
      out.t_first = f.t_first;
      out.t_last = f.t_last;
      out.t_end = f.t_end;
      out.t_sfd = f.t_sfd;
      out.sfd = f.sfd;
      out.id = f.id;
      if (first != null && pieces > 1) begin
        out.t_start = first.t_start;
        out.t_sfd = first.t_sfd;
        out.t_first = first.t_first;
        out.start_lane = first.start_lane;
        out.gap_before = first.gap_before;
        out.sfd = first.sfd;
        out.id = first.id;
      end
      if (inner != null) inner.put(out);
    endfunction

    function void clear_assembly();
      assembling = 0;
      assembled.delete();
      pieces = 0;
      first = null;
      cut_sent = 0;
    endfunction

    function void drop_assembly(tb_frame f, string why);
      if (!assembling) return;
      assembly_errors++;
      if (transmit) violation(why);
      if (!transmit && pass_errors && !cut_sent) forward(f, assembled, 1);
      clear_assembly();
    endfunction

    function void link_loss();
      if (assembling) begin
        assembly_errors++;
        clear_assembly();
      end
      next_frame_count = -1;
    endfunction

    // The receiver ends a frame on the stream once its bytes reach the cut, so the core drops it
    // as an oversize cut and the rest of its mPackets only run the fragment rules.
    function void cut_check(tb_frame f, const ref bytes_t frame_bytes);
      bytes_t head;
      if (transmit || !cut_at_limit || cut_sent || frame_bytes.size() < MergeCutBytes) return;
      for (int i = 0; i < MergeCutBytes; i++) head.push_back(frame_bytes[i]);
      forward(f, head, 0, 1);
      cut_sent = 1;
    endfunction

    function int frame_class(const ref bytes_t data);
      if (data.size() < 15) return -1;
      return (data[12] == 8'h81 && data[13] == 8'h00) ? int'(data[14] >> 5) : 0;
    endfunction

    function bit verify_ok(bytes_t data);
      if (data.size() != 64) return 0;
      for (int i = 0; i < 60; i++) if (data[i] != 0) return 0;
      return check_word(data, 60) == (~crc32_of(data, 0, 60) ^ MCrcMask);
    endfunction

    virtual function void put(tb_frame f);
      bytes_t data = f.data;
      int n = data.size();
      int start = smd_start_index(f.sfd);
      int cont = smd_cont_index(f.sfd);

      // An errored continuation ends the frame in assembly, which goes on whole with the error
      // mark, as an aborted frame does. Express frames and other line errors pass unchanged, and
      // the sink decides whether an error was allowed.
      if (transmit && f.err && cont >= 0 && assembling) begin
        bytes_t whole = assembled;
        for (int i = 1; i < n; i++) whole.push_back(data[i]);
        pieces++;
        forward(f, whole, 1);
        clear_assembly();
        return;
      end
      // SMD-C after a 7-octet preamble sits in the place of SMD-S, where it is not defined
      if (f.bad_preamble && cont >= 0 && !f.err) begin
        smd_errors++;
        if (transmit) violation($sformatf("SMD-C 0x%02h not after a 6-octet preamble", f.sfd));
        return;
      end
      if (transmit && f.bad_preamble && f.sfd != Sfd)
        violation($sformatf("mPacket with SMD 0x%02h after a bad preamble", f.sfd));
      if (f.sfd == Sfd || f.err || f.no_end || f.cut) begin
        if (f.sfd == Sfd) express++;
        if (inner != null) inner.put(f);
        return;
      end

      if (keep_packets && (start >= 0 || cont >= 0)) begin
        bytes_t carried;
        if (start >= 0) carried = data;
        else if (assembling) carried = assembled;
        packet_start.push_back(f.t_start);
        packet_end.push_back(f.t_end);
        packet_class.push_back(frame_class(carried));
        packet_first.push_back(start >= 0);
        packet_errored_final.push_back(0);
      end

      if (f.sfd == SmdVerify || f.sfd == SmdRespond) begin
        if (!verify_ok(data)) begin
          bad_checks++;
          if (transmit) violation($sformatf("malformed verify or respond, %0d bytes", n));
        end else if (f.sfd == SmdVerify) begin
          verifies++;
          verify_times.push_back(f.t_start);
        end else begin
          responds++;
          respond_times.push_back(f.t_start);
        end
        return;
      end

      if (start >= 0) begin
        bit [31:0] running;
        drop_assembly(f, "SMD-S while a frame is in assembly");
        preemptable++;
        if (transmit && next_frame_count >= 0 && start != next_frame_count)
          violation($sformatf("frame count %0d after %0d", start, (next_frame_count + 3) % 4));
        next_frame_count = (start + 1) % 4;
        if (n >= 4 && fcs_ok_bytes(data)) begin
          completed++;
          if (inner != null) forward(f, data, 0);
          return;
        end
        running = n >= 4 ? crc32_of(data, 0, n - 4) : 32'h0;
        if (n >= 4 && check_word(data, n - 4) == (~running ^ MCrcMask)) begin
          assembling = 1;
          expected = 0;
          assembled.delete();
          for (int i = 0; i < n - 4; i++) assembled.push_back(data[i]);
          crc = running;
          pieces = 1;
          first = f;
          if (transmit && n < min_fragment)
            violation($sformatf("first mPacket of %0d bytes, minimum %0d", n, min_fragment));
          return;
        end
        fcs_errors++;
        bad_checks++;
        if (transmit) violation("SMD-S mPacket with neither check good");
        if (!transmit && pass_errors) forward(f, data, 0);
        return;
      end

      if (cont >= 0) begin
        int count = n > 0 ? frag_index(data[0]) : -1;
        bit [31:0] running;
        bytes_t whole;
        fragments++;
        if (!assembling) begin
          smd_errors++;
          if (transmit) violation("SMD-C with no frame in assembly");
          return;
        end
        fragments_received++;
        if (count != expected) begin
          drop_assembly(f, $sformatf("fragment count %0d, expected %0d", count, expected));
          return;
        end
        pieces++;
        whole = assembled;
        for (int i = 1; i < n; i++) whole.push_back(data[i]);
        if (n >= 5 && fcs_ok_bytes(whole)) begin
          if (transmit && n - 1 < 64)
            violation($sformatf("final mPacket of %0d bytes", n - 1));
          preempted++;
          completed++;
          if (!transmit && cut_at_limit && whole.size() >= MergeCutBytes) cut_check(f, whole);
          else begin
            reassembled++;
            forward(f, whole, 0);
          end
          clear_assembly();
          return;
        end
        running = n >= 5 ? crc32_of(data, 1, n - 4, crc) : crc;
        if (n >= 5 && check_word(data, n - 4) == (~running ^ MCrcMask)) begin
          if (transmit && n - 1 < min_fragment)
            violation($sformatf("continuation of %0d bytes, minimum %0d", n - 1, min_fragment));
          for (int i = 1; i < n - 4; i++) assembled.push_back(data[i]);
          crc = running;
          expected = (expected + 1) % 4;
          cut_check(f, assembled);
          return;
        end
        if (n == 5 && check_word(data, 1) == ~(~crc ^ MCrcMask)) begin
          errored_finals++;
          if (keep_packets) packet_errored_final[$] = 1;
          if (transmit) begin
            assembly_errors++;
            clear_assembly();
            return;
          end
        end
        // the receiver ends the partial frame with the bytes of this mPacket
        bad_checks++;
        for (int i = 1; i < n; i++) assembled.push_back(data[i]);
        drop_assembly(f, "continuation with neither check good");
        return;
      end

      smd_errors++;
      if (transmit) violation($sformatf("undefined SMD 0x%02h", f.sfd));
    endfunction
  endclass
