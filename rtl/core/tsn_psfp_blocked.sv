module tsn_psfp_blocked #(
    parameter  int unsigned Filters = 256,
    localparam int unsigned FilterW = (Filters > 1) ? $clog2(Filters) : 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic               set_valid,
    input logic [FilterW-1:0] set_filter,
    input logic               clear_valid,
    input logic [FilterW-1:0] clear_filter,
    input logic               inject_valid,
    input logic [FilterW-1:0] inject_filter,

    output logic [Filters-1:0] blocked,
    output tsn_pkg::fault_t    fault
);

  import tsn_pkg::FaultCorrected;
  import tsn_pkg::UnitPsfp;

  localparam int unsigned GroupSize = 16;
  localparam int unsigned Groups = (Filters + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned BitW = $clog2(GroupSize);
  localparam logic [15:0] IndexBase = 16'h4000;

  // next state, a frame that sets a bit wins over a clear in the same cycle
  logic [Filters-1:0] blocked_d;

  always_comb begin
    blocked_d = blocked;
    if (clear_valid) begin
      blocked_d[clear_filter] = 1'b0;
    end
    if (set_valid) begin
      blocked_d[set_filter] = 1'b1;
    end
  end

  // three copies
  // The copies are built differently (plain, inverted, loaded on change) so that synthesis
  // cannot merge them, and every copy reloads from the vote, so an upset lasts one cycle.
  logic [Filters-1:0] copy0_q;
  logic [Filters-1:0] copy1_q;
  logic [Filters-1:0] copy2_q;
  logic [Filters-1:0] inject_mask;
  logic [Filters-1:0] copy0;
  logic [Filters-1:0] copy1;
  logic [Filters-1:0] copy2;

  always_comb begin
    inject_mask = '0;
    if (inject_valid) begin
      inject_mask[inject_filter] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy0_q <= '0;
    end else begin
      copy0_q <= blocked_d ^ inject_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy1_q <= '1;
    end else begin
      copy1_q <= ~blocked_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy2_q <= '0;
    end else if (copy2_q != blocked_d) begin
      copy2_q <= blocked_d;
    end
  end

  assign copy0   = copy0_q;
  assign copy1   = ~copy1_q;
  assign copy2   = copy2_q;
  assign blocked = (copy0 & copy1) | (copy1 & copy2) | (copy0 & copy2);

  // report the lowest disagreeing bit, group first
  logic [Groups*GroupSize-1:0] mismatch;
  logic [Groups-1:0] group_hit;
  logic [Groups-1:0][BitW-1:0] group_bit;
  logic [Groups-1:0] group_hit_q;
  logic [Groups-1:0][BitW-1:0] group_bit_q;
  logic pick_valid;
  logic [GroupW-1:0] pick_group;

  assign mismatch = (Groups * GroupSize)'((copy0 ^ copy1) | (copy0 ^ copy2));

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_hit[g] = 1'b0;
      group_bit[g] = '0;
      for (int b = GroupSize - 1; b >= 0; b--) begin
        if (mismatch[g*GroupSize+b]) begin
          group_hit[g] = 1'b1;
          group_bit[g] = BitW'(b);
        end
      end
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_group = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_hit_q[g]) begin
        pick_valid = 1'b1;
        pick_group = GroupW'(g);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_hit_q <= '0;
      group_bit_q <= '0;
      fault <= '0;
    end else begin
      group_hit_q <= group_hit;
      group_bit_q <= group_bit;
      fault <= '0;
      fault.unit <= UnitPsfp;
      fault.fault_class <= FaultCorrected;
      if (pick_valid) begin
        fault.valid <= 1'b1;
        fault.index <= IndexBase | 16'({pick_group, group_bit_q[pick_group]});
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(blocked_d));

endmodule
