// Random legal stimulus for the formal harnesses, so that their properties also run as
// concurrent assertions in simulation.
module tb_formal;
  import tsn_frer_pkg::*;

  localparam int unsigned Depth = 64;
  localparam int unsigned Cycles = 200_000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // pool: take whenever offered at random, push back a random owned cell
  logic take;
  logic push_valid;
  logic [5:0] push_id;
  logic [Depth-1:0] owned;
  int unsigned taken;
  int unsigned pushed;

  tsn_formal_pool #(
      .Depth(Depth)
  ) u_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (take),
      .push_valid(push_valid),
      .push_id   (push_id)
  );

  // recovery: frames around a watched number that sits near the wrap, timers and resets
  op_e kind;
  logic has_seq;
  logic [15:0] seq;
  inst_cfg_t cfg;
  logic [15:0] watched;
  logic [15:0] base;
  int unsigned watched_frames;

  tsn_formal_recover u_recover (
      .clk    (clk),
      .rst_n  (rst_n),
      .kind   (kind),
      .has_seq(has_seq),
      .seq    (seq),
      .cfg    (cfg),
      .watched(watched)
  );

  initial begin
    rst_n = 1'b0;
    take = 1'b0;
    push_valid = 1'b0;
    push_id = '0;
    owned = '0;
    taken = 0;
    pushed = 0;
    kind = OpFrame;
    has_seq = 1'b1;
    seq = '0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.history_length = 6'd8;
    cfg.reset_msec = 16'd40;
    watched = 16'hfffe;
    base = 16'hffe0;
    watched_frames = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      take = u_pool.avail_valid && ($urandom_range(3) != 0);
      push_valid = 1'b0;
      if (owned != '0 && $urandom_range(2) == 0) begin
        int unsigned pick;
        pick = $urandom_range(Depth - 1);
        while (!owned[pick]) pick = (pick + 1) % Depth;
        if (!(take && u_pool.avail_id == 6'(pick))) begin
          push_valid = 1'b1;
          push_id = 6'(pick);
        end
      end

      // history lengths and watched numbers change only across a reset of the harness state
      if (cycle % 5000 == 4999) begin
        cfg.history_length = 6'($urandom_range(40));
        watched = 16'($urandom);
        base = watched - 16'd24;
      end
      if (cycle % 200 == 0) base = watched - 16'($urandom_range(40));
      case ($urandom_range(19))
        0: kind = OpTimer;
        1: kind = OpReset;
        default: kind = OpFrame;
      endcase
      has_seq = $urandom_range(15) != 0;
      seq = base + 16'($urandom_range(48));
      if (kind == OpFrame && $urandom_range(7) == 0) base = base + 16'($urandom_range(6));
      if (kind == OpFrame && has_seq && seq == watched) watched_frames++;

      @(posedge clk);
      if (take) owned[u_pool.avail_id] = 1'b1;
      if (take) taken++;
      if (push_valid) begin
        owned[push_id] = 1'b0;
        pushed++;
      end
    end
    if (taken < 1000 || pushed < 1000 || watched_frames < 100) begin
      $display("FAIL stimulus too thin: %0d taken, %0d pushed, %0d watched frames", taken, pushed,
               watched_frames);
    end else begin
      $display("PASS %0d cells taken, %0d pushed, %0d watched frames", taken, pushed,
               watched_frames);
    end
    $finish;
  end

endmodule
