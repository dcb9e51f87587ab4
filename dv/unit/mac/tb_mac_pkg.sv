package tb_mac_pkg;
  typedef byte unsigned bytes_t[$];

  localparam byte unsigned Sfd = 8'hD5;

  `include "tb_frame.svh"
  `include "tb_mac_merge.svh"
endpackage
