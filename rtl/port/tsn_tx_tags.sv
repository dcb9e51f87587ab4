module tsn_tx_tags #(
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,

    // first word of a frame leaving each fifo, with the frame's tag
    input logic [1:0]                    start,
    input logic [1:0][tsn_pkg::TagW-1:0] start_tag,
    // a started frame that the MAC merge dropped or abandoned before its preamble left
    input logic [1:0]                    unsent,

    // start delimiter event of the encoder, with the fifo its frame was taken from
    input  logic                     sfd_valid,
    input  logic                     sfd_fifo,
    output logic                     event_fifo,
    output logic [tsn_pkg::TagW-1:0] event_tag
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  // Tags of started frames wait here for the SFD event of their frame. Frames of one FIFO start
  // in the order they were taken, so the event takes the oldest tag of the FIFO it names. An
  // event with no tag waiting takes the tag of the last frame started. A frame that the MAC
  // merge drops or abandons unsent takes its tag with it, and the queues are emptied while the
  // link is down.
  logic [1:0] waiting;
  logic [1:0][tsn_pkg::TagW-1:0] head_tag;
  logic [1:0] pop;

  for (genvar f = 0; f < 2; f++) begin : g_fifo
    logic [Depth-1:0][tsn_pkg::TagW-1:0] tag_q;
    logic [CountW-1:0] count_q;
    logic [tsn_pkg::TagW-1:0] last_q;
    logic [CountW-1:0] slot;
    logic keep;

    assign slot = count_q - CountW'(pop[f]);
    assign keep = start[f] && slot < CountW'(Depth);
    assign waiting[f] = count_q != '0;
    assign head_tag[f] = count_q != '0 ? tag_q[0] : last_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_q   <= '0;
        count_q <= '0;
        last_q  <= '0;
      end else begin
        if (start[f]) begin
          last_q <= start_tag[f];
        end
        if (!link_up) begin
          count_q <= '0;
        end else begin
          if (pop[f]) begin
            for (int unsigned i = 0; i + 1 < Depth; i++) begin
              tag_q[i] <= tag_q[i+1];
            end
          end
          if (keep) begin
            tag_q[slot] <= start_tag[f];
          end
          count_q <= slot + CountW'(keep);
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || !link_up) start[f] |-> keep);
    assert property (@(posedge clk) disable iff (!rst_n || !link_up) $past(
        link_up
    ) && unsent[f] |-> waiting[f]);
    // every start delimiter finds the tag of its frame
    assert property (@(posedge clk) disable iff (!rst_n || !link_up) $past(
        link_up
    ) && sfd_valid && sfd_fifo == 1'(f) |-> waiting[f]);
  end

  assign event_fifo = sfd_fifo;
  assign event_tag = head_tag[sfd_fifo];

  // an unsent frame is the oldest waiting one of its FIFO, since every frame before it has started
  assign pop[0] = ((sfd_valid && !sfd_fifo) || unsent[0]) && waiting[0];
  assign pop[1] = ((sfd_valid && sfd_fifo) || unsent[1]) && waiting[1];

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !(start[0] && start[1]));
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(sfd_valid && !sfd_fifo && unsent[0]) && !(sfd_valid && sfd_fifo && unsent[1]));

endmodule
