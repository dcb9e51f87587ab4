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
  int target_base[$];
  int request[$];
  int unwritten_reads[$];

  upset_t upsets[$];
  int armed_count;

  // words written since reset, target_base[target] + word
  bit written[];

  // core cycle, updated by the test after every rising edge
  longint cycle;

  function automatic int add_target(string path, int depth, int width);
    int cut = path.len();
    int base = written.size();
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == ".") begin
        cut = i;
        break;
      end
    end
    target_path.push_back(path.substr(0, cut - 1));
    target_depth.push_back(depth);
    target_width.push_back(width);
    target_base.push_back(base);
    request.push_back(-1);
    unwritten_reads.push_back(0);
    written = new[base + depth] (written);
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

  function automatic bit is_written(int target, int word);
    return written[target_base[target]+word];
  endfunction

  function automatic void mark_written(int target, int word);
    if (word >= 0 && word < target_depth[target]) written[target_base[target]+word] = 1'b1;
  endfunction

  // a read of a word that holds no state since reset
  function automatic void mark_read(int target, int word);
    if (word >= 0 && word < target_depth[target] && !written[target_base[target]+word])
      unwritten_reads[target]++;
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
    input logic rst_n,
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
    else if (rst_n === 1'b1 && en === 1'b1 && we === 1'b0) tb_upset_pkg::mark_read(id, addr);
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
    input logic rst_n,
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

    if (rst_n === 1'b1 && re === 1'b1) tb_upset_pkg::mark_read(id, raddr);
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

// The blocked states of policing are held in three copies that are voted and reloaded every
// cycle, so the edge after the flip is the use. The bit index picks the copy.
module tb_upset_voted #(
    parameter int unsigned Filters = 1
) (
    input logic clk
);

  int id;

  initial begin
    id = tb_upset_pkg::add_target($sformatf("%m"), Filters, 3);
    for (int i = 0; i < Filters; i++) tb_upset_pkg::mark_written(id, i);
  end

  always @(negedge clk) begin
    int upset;
    int word;

    upset = tb_upset_pkg::request[id];
    if (upset >= 0) begin
      word = tb_upset_pkg::upsets[upset].word;
      tb_upset_pkg::request[id] = -1;
      case (tb_upset_pkg::upsets[upset].bit_index)
        0: tsn_psfp_blocked.copy0_q[word] = ~tsn_psfp_blocked.copy0_q[word];
        1: tsn_psfp_blocked.copy1_q[word] = ~tsn_psfp_blocked.copy1_q[word];
        default: tsn_psfp_blocked.copy2_q[word] = ~tsn_psfp_blocked.copy2_q[word];
      endcase
      tb_upset_pkg::arm(upset, word);
      tb_upset_pkg::mark_used(upset);
    end
  end

endmodule

// The isolation policy is one codeword decoded in every cycle. A write or repair at the next
// edge replaces it before the decoder reports it.
module tb_upset_policy #(
    parameter int unsigned CodeW = 1
) (
    input logic clk,
    input logic code_we
);

  int id;

  initial begin
    id = tb_upset_pkg::add_target($sformatf("%m"), 1, CodeW);
    tb_upset_pkg::mark_written(id, 0);
  end

  always @(negedge clk) begin
    int upset;
    int bit_index;

    upset = tb_upset_pkg::request[id];
    if (upset >= 0) begin
      bit_index = tb_upset_pkg::upsets[upset].bit_index;
      tb_upset_pkg::request[id] = -1;
      tsn_psfp_isolate.code_q[bit_index] = ~tsn_psfp_isolate.code_q[bit_index];
      tb_upset_pkg::arm(upset, 0);
      if (code_we) tb_upset_pkg::mark_overwritten(upset);
      else tb_upset_pkg::mark_used(upset);
    end
  end

endmodule

bind tsn_ram_sp tb_upset_sp #(
    .Depth(Depth),
    .Width(StoreW)
) u_upset (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .we   (we),
    .addr (int'(addr))
);

bind tsn_ram_1r1w tb_upset_1r1w #(
    .Depth(Depth),
    .Width(StoreW)
) u_upset (
    .clk  (clk),
    .rst_n(rst_n),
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

bind tsn_psfp_blocked tb_upset_voted #(
    .Filters(Filters)
) u_upset (
    .clk(clk)
);

bind tsn_psfp_isolate tb_upset_policy #(
    .CodeW(CodeW)
) u_upset (
    .clk    (clk),
    .code_we(code_we)
);
