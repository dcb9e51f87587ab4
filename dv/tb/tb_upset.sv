`timescale 1ps / 1ps

package tb_upset_pkg;

  typedef enum int {
    UpsetQueued,
    UpsetArmed,
    UpsetUsed,
    UpsetOverwritten
  } upset_state_e;

  typedef struct {
    int target;
    int word;
    int bit_index;
    int expected_index;
    longint injected;
    longint used;
    upset_state_e state;
  } upset_t;

  // storage that a checker has registered
  string target_path[$];
  int target_depth[$];
  int target_width[$];
  int request[$];

  upset_t upsets[$];
  int armed_count;

  // words written since reset, by target << 32 | word
  bit written[longint];

  // core cycle, updated by the test after every rising edge
  longint cycle;

  function automatic int add_target(string path, int depth, int width);
    int cut = path.len();
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == ".") begin
        cut = i;
        break;
      end
    end
    target_path.push_back(path.substr(0, cut - 1));
    target_depth.push_back(depth);
    target_width.push_back(width);
    request.push_back(-1);
    return target_path.size() - 1;
  endfunction

  function automatic void arm(int upset, int expected_index);
    upsets[upset].state = UpsetArmed;
    upsets[upset].injected = cycle;
    upsets[upset].expected_index = expected_index;
    armed_count++;
  endfunction

  // a read sampled at the next rising edge is the use
  function automatic void mark_used(int upset);
    upsets[upset].state = UpsetUsed;
    upsets[upset].used = cycle + 1;
    armed_count--;
  endfunction

  function automatic void mark_written(int target, int word);
    written[(longint'(target) << 32) | longint'(word)] = 1'b1;
  endfunction

  function automatic void mark_overwritten(int upset);
    upsets[upset].state = UpsetOverwritten;
    upsets[upset].used = cycle + 1;
    armed_count--;
  endfunction

endpackage

// Flips and port samples are taken on the falling edge, so that a flip is in the array before
// the next read and the port signals are settled.
module tb_upset_sp #(
    parameter int unsigned Depth = 1,
    parameter int unsigned Width = 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input int   addr
);

  int id;
  int armed[int];

  initial id = tb_upset_pkg::add_target($sformatf("%m"), Depth, Width);

  always @(negedge clk) begin
    int upset;
    int word;

    upset = tb_upset_pkg::request[id];
    if (upset >= 0) begin
      word = tb_upset_pkg::upsets[upset].word;
      tb_upset_pkg::request[id] = -1;
      tsn_ram_sp.flip_stored_bit(word, tb_upset_pkg::upsets[upset].bit_index);
      tb_upset_pkg::arm(upset, word);
      armed[word] = upset;
    end

    if (en === 1'b1 && we === 1'b1) tb_upset_pkg::mark_written(id, addr);
    if (en === 1'b1 && armed.num() != 0 && armed.exists(addr)) begin
      if (we) tb_upset_pkg::mark_overwritten(armed[addr]);
      else tb_upset_pkg::mark_used(armed[addr]);
      armed.delete(addr);
    end
  end

endmodule

module tb_upset_1r1w #(
    parameter int unsigned Depth = 1,
    parameter int unsigned Width = 1
) (
    input logic clk,
    input logic we,
    input int   waddr,
    input logic re,
    input int   raddr
);

  int id;
  int armed[int];

  initial id = tb_upset_pkg::add_target($sformatf("%m"), Depth, Width);

  always @(negedge clk) begin
    int upset;
    int word;

    upset = tb_upset_pkg::request[id];
    if (upset >= 0) begin
      word = tb_upset_pkg::upsets[upset].word;
      tb_upset_pkg::request[id] = -1;
      tsn_ram_1r1w.flip_stored_bit(word, tb_upset_pkg::upsets[upset].bit_index);
      tb_upset_pkg::arm(upset, word);
      armed[word] = upset;
    end

    if (we === 1'b1) tb_upset_pkg::mark_written(id, waddr);

    // a read in the cycle of a write to the same word returns the old word
    if (armed.num() != 0) begin
      if (re === 1'b1 && armed.exists(raddr)) begin
        tb_upset_pkg::mark_used(armed[raddr]);
        armed.delete(raddr);
      end
      if (we === 1'b1 && armed.exists(waddr)) begin
        tb_upset_pkg::mark_overwritten(armed[waddr]);
        armed.delete(waddr);
      end
    end
  end

endmodule

// The registers are decoded in every cycle, so the edge after the flip is the use. A write or
// repair in that cycle replaces the codeword before the decoder reports it.
module tb_upset_regs #(
    parameter int unsigned NumRegs = 1,
    parameter int unsigned CodeW = 1
) (
    input logic                     clk,
    input logic [NumRegs-1:0]       code_we,
    input logic [NumRegs-1:0][15:0] reg_addr
);

  int id;

  // every register holds its reset value
  initial begin
    id = tb_upset_pkg::add_target($sformatf("%m"), NumRegs, CodeW);
    for (int i = 0; i < NumRegs; i++) tb_upset_pkg::mark_written(id, i);
  end

  always @(negedge clk) begin
    int upset;
    int word;
    int bit_index;

    upset = tb_upset_pkg::request[id];
    if (upset >= 0) begin
      word = tb_upset_pkg::upsets[upset].word;
      bit_index = tb_upset_pkg::upsets[upset].bit_index;
      tb_upset_pkg::request[id] = -1;
      tsn_csr_regs.code_q[word][bit_index] = ~tsn_csr_regs.code_q[word][bit_index];
      tb_upset_pkg::arm(upset, int'(reg_addr[word]));
      if (code_we[word]) tb_upset_pkg::mark_overwritten(upset);
      else tb_upset_pkg::mark_used(upset);
    end
  end

endmodule

bind tsn_ram_sp tb_upset_sp #(
    .Depth(Depth),
    .Width(StoreW)
) u_upset (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(int'(addr))
);

bind tsn_ram_1r1w tb_upset_1r1w #(
    .Depth(Depth),
    .Width(StoreW)
) u_upset (
    .clk  (clk),
    .we   (we),
    .waddr(int'(waddr)),
    .re   (re),
    .raddr(int'(raddr))
);

bind tsn_csr_regs tb_upset_regs #(
    .NumRegs(NumRegs),
    .CodeW  (CodeW)
) u_upset (
    .clk     (clk),
    .code_we (code_we),
    .reg_addr(reg_addr)
);
