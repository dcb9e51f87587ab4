// a good frame run through the crc with its fcs, from the all-ones start, leaves this constant
// in the crc state before the final complement
function automatic logic tsn_crc32_residue_ok(input logic [31:0] crc_state);
  return crc_state == 32'hDEBB_20E3;
endfunction
