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

  // cell block: frames written, dropped or released at random, scrubs of its three small RAMs
  logic wr_go;
  logic end_go;
  logic end_drop;
  logic [1:0] end_copies;
  logic release_go;
  logic [1:0] release_pick;
  logic scrub_go;
  logic [1:0] scrub_table;
  logic [3:0] scrub_row;

  tsn_formal_cells #(
      .Scrub (1'b1),
      .Frames(4),
      .Cfg   (tsn_pkg::CfgFormal)
  ) u_cells (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_go       (wr_go),
      .end_go      (end_go),
      .end_drop    (end_drop),
      .end_copies  (end_copies),
      .release_go  (release_go),
      .release_pick(release_pick),
      .scrub_go    (scrub_go),
      .scrub_table (scrub_table),
      .scrub_row   (scrub_row)
  );

  initial begin
    rst_n = 1'b0;
    wr_go = 1'b0;
    end_go = 1'b0;
    end_drop = 1'b0;
    end_copies = '0;
    release_go = 1'b0;
    release_pick = '0;
    scrub_go = 1'b0;
    scrub_table = '0;
    scrub_row = '0;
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
      wr_go = $urandom_range(1) == 0;
      end_go = $urandom_range(3) == 0;
      end_drop = $urandom_range(4) == 0;
      end_copies = 2'($urandom);
      release_go = $urandom_range(1) == 0;
      release_pick = 2'($urandom);
      scrub_go = $urandom_range(7) == 0;
      scrub_table = 2'($urandom);
      scrub_row = 4'($urandom);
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
    if (taken < 1000 || pushed < 1000 || watched_frames < 100 ||
        u_cells.u_check.checked_steps < 1000 || u_cells.u_check.checked_pushes < 1000) begin
      $display("FAIL stimulus too thin: %0d taken, %0d pushed, %0d watched frames, %0d steps",
               taken, pushed, watched_frames, u_cells.u_check.checked_steps);
    end else begin
      $display("PASS %0d cells taken, %0d pushed, %0d watched frames, %0d release steps", taken,
               pushed, watched_frames, u_cells.u_check.checked_steps);
    end
    $finish;
  end

endmodule
