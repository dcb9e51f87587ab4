// MAC merge codes in place of the SFD, and the fragment count codes
localparam byte unsigned SmdVerify = 8'h07;
localparam byte unsigned SmdRespond = 8'h19;
localparam byte unsigned SmdStart[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
localparam byte unsigned SmdCont[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
localparam byte unsigned FragCount[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};

// a start code of the MAC merge sublayer other than the SFD
function automatic bit merge_code(byte unsigned code);
  if (code == SmdVerify || code == SmdRespond) return 1;
  for (int n = 0; n < 4; n++) if (code == SmdStart[n] || code == SmdCont[n]) return 1;
  return 0;
endfunction

// an SMD-C code, which sits one octet earlier than the SFD because the fragment count follows it
function automatic bit continuation_code(byte unsigned code);
  for (int n = 0; n < 4; n++) if (code == SmdCont[n]) return 1;
  return 0;
endfunction

class tb_frame;
  bytes_t data;
  int port = -1;
  int start_lane = -1;
  longint gap_before = -1;  // bytes from the terminate (or last GMII byte) to the next start
  bit err;  // error character, other control character, rx_er or tx_er
  bit bad_preamble;
  byte unsigned sfd = Sfd;  // the SFD or, on a MAC merge link, the SMD code
  bit no_end;  // ended without a terminate
  bit cut;  // 1536 bytes reached without an end
  int wire_len;  // bytes seen, also past KeepBytes
  realtime t_start;
  realtime t_sfd;
  realtime t_first;
  realtime t_last;
  realtime t_end;
  int id = -1;  // set by a bench that needs to find the frame it sent

  function int len();
    return data.size();
  endfunction

  function string describe();
    return $sformatf(
        "port %0d len %0d lane %0d gap %0d err %0d no_end %0d cut %0d pre %0d first %0t last %0t",
        port,
        wire_len,
        start_lane,
        gap_before,
        err,
        no_end,
        cut,
        bad_preamble,
        t_first,
        t_last
    );
  endfunction
endclass

virtual class frame_sink;
  pure virtual function void put(tb_frame f);
endclass

// collects frames into a queue, for the BFM tests
class frame_list extends frame_sink;
  tb_frame frames[$];
  virtual function void put(tb_frame f);
    frames.push_back(f);
  endfunction
endclass
