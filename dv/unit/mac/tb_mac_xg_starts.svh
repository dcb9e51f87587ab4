  // ---------------------------------------------------------------- 10G receive starts and ends

  function automatic rx_frame xg_frame(int kind, int length, int start_lane, bit tight);
    rx_frame f = make_rx(PortXg, kind, length);
    f.start_lane = start_lane;
    f.tight = tight;
    return f;
  endfunction

  // a frame of the given data bytes and no terminate, ended by the next start or an idle
  function automatic rx_frame xg_open_frame(int length, int start_lane);
    rx_frame f = xg_frame(KindErr, length, start_lane, 0);
    f.err_pos = -1;
    f.no_term = 1;
    return f;
  endfunction

  // A start in lane 4 of the word that ends the frame before it, after its terminate or after
  // data with no terminate, and starts in either lane behind frames of either alignment.
  task automatic rx_xg_tight_starts();
    int delivered = rx_delivered[PortXg];
    int sent = 0;
    for (int i = 0; i < 8; i++) begin
      queue_rx(PortXg, xg_frame(KindGood, 8 * $urandom_range(24, 8) + i % 4, 0, 0));
      queue_rx(PortXg, xg_frame(KindGood, $urandom_range(200, 64), 4, 1));
      sent += 2;
    end
    for (int i = 0; i < 8; i++) begin
      queue_rx(PortXg, xg_open_frame(200 + i, 0));
      queue_rx(PortXg, xg_frame(KindGood, $urandom_range(200, 64), -1, 1));
      sent += 2;
    end
    for (int i = 0; i < 16; i++) begin
      if (i % 2 == 0) queue_rx(PortXg, xg_frame(KindGood, $urandom_range(300, 64), 4 * (i / 8), 0));
      else queue_rx(PortXg, xg_open_frame($urandom_range(300, 64), 4 * (i / 8)));
      queue_rx(PortXg, xg_frame(KindGood, $urandom_range(200, 64), -1, 1));
      sent += 2;
    end
    wait_rx_idle(PortXg);
    if (rx_delivered[PortXg] - delivered != sent)
      fail($sformatf("10G starts behind a frame end: %0d frames delivered of %0d",
                     rx_delivered[PortXg] - delivered, sent));
  endtask

  // A control character in place of a data byte ends the frame with a receive error, in the first
  // byte after the SFD as well, and so does a terminate there.
  task automatic rx_xg_control_in_data();
    byte unsigned chars[4] = '{8'h9C, 8'h9C, 8'h9C, 8'hFD};
    int positions[4] = '{0, 1, 99, 0};
    int delivered = rx_delivered[PortXg];
    int phy = rx_status_count[PortXg][RxPhyErr];
    int sent = 0;
    foreach (chars[k])
    for (int lane = 0; lane < 8; lane += 4) begin
      rx_frame f = xg_frame(KindCtrl, 100, lane, 0);
      f.ctrl_pos = positions[k];
      f.ctrl_char = chars[k];
      queue_rx(PortXg, f);
      queue_rx(PortXg, xg_frame(KindGood, $urandom_range(200, 64), -1, 0));
      sent++;
    end
    wait_rx_idle(PortXg);
    if (rx_delivered[PortXg] - delivered != 2 * sent ||
        rx_status_count[PortXg][RxPhyErr] - phy != sent)
      fail($sformatf("10G control characters in data: %0d frames delivered of %0d, %0d receive errors of %0d",
                     rx_delivered[PortXg] - delivered, 2 * sent,
                     rx_status_count[PortXg][RxPhyErr] - phy, sent));
  endtask
