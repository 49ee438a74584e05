module lud_dma_iso_end
  import lud_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic resetting,
    input logic flush,

    // commits, discards, lost ends and boundaries from prot
    input logic                  commit,
    input logic [           3:0] commit_ep,
    input logic [PAGE_WIDTH-1:0] commit_page,
    input logic                  discard,
    input logic [           3:0] discard_ep,
    input logic                  lost_last,
    input logic [           3:0] lost_last_ep,
    input logic [    EP_NUM-1:0] boundary,

    // packets started on the pbuf read port, and ends taken by lud_dma_out
    input logic                  start,
    input logic [           3:0] start_ep,
    input logic [PAGE_WIDTH-1:0] start_page,
    input logic                  take,
    input logic [           3:0] take_ep,

    // endpoint commands, halts and disables cancel the ends of an endpoint
    input logic                    ep_cmd,
    input logic [EP_IDX_WIDTH-1:0] ep_cmd_ep,
    input logic                    halt_req,
    input logic [EP_IDX_WIDTH-1:0] halt_ep,
    input logic [      EP_NUM-1:0] ep_enable,

    // endpoints whose newest end waits for a boundary, whose oldest end has no packet
    // left ahead of it and is not yet due, and whose oldest end is due
    output logic [EP_NUM-1:0] waiting,
    output logic [EP_NUM-1:0] hold,
    output logic [EP_NUM-1:0] due
);

  localparam int unsigned CountWidth = PAGE_WIDTH + 1;

  // Packets committed and not yet started, per endpoint. pbuf queues at most one
  // packet per page. A start without a count is a packet that hs committed.
  logic [EP_NUM-1:0][CountWidth-1:0] queued;

  // An end that still has a packet ahead of it is kept as a mark on the first page of
  // the last packet committed before it, and becomes owed when that packet starts. A
  // page is the first page of at most one queued packet, and every end follows a commit
  // of its endpoint, so the marks hold every end of every endpoint in its place.
  logic [PAGE_COUNT-1:0] end_after;
  logic [EP_NUM-1:0][PAGE_WIDTH-1:0] last_page;

  // The oldest queued packets of an endpoint whose marks a cancel voided
  logic [EP_NUM-1:0][CountWidth-1:0] stale;

  // an end with every packet ahead of it started, and a newest end with neither a
  // boundary nor a later commit since it was lost
  logic [EP_NUM-1:0] owed;
  logic [EP_NUM-1:0] open;

  logic start_marked;
  logic [EP_NUM-1:0] cancel;
  logic [EP_NUM-1:0][CountWidth-1:0] count_next;
  logic [EP_NUM-1:0][CountWidth-1:0] stale_next;
  logic [EP_NUM-1:0] mark_set;

  assign start_marked = end_after[start_page] && (stale[start_ep] == '0) &&
      (queued[start_ep] != '0);

  always_comb begin
    for (int unsigned e = 0; e < EP_NUM; e++) begin
      logic started;
      logic lost;
      started = start && (start_ep == 4'(e));
      lost = lost_last && (lost_last_ep == 4'(e));
      cancel[e] = (ep_cmd && (ep_cmd_ep == {1'b0, 4'(e)})) ||
          (halt_req && (halt_ep == {1'b0, 4'(e)})) || !ep_enable[e];

      // queue count
      count_next[e] = queued[e];
      if (discard && (discard_ep == 4'(e))) begin
        count_next[e] = '0;
      end
      if (commit && (commit_ep == 4'(e))) begin
        count_next[e] = count_next[e] + 1'b1;
      end
      if (started && (count_next[e] != '0)) begin
        count_next[e] = count_next[e] - 1'b1;
      end

      // voided marks
      stale_next[e] = stale[e];
      if (discard && (discard_ep == 4'(e))) begin
        stale_next[e] = '0;
      end
      if (started && (stale_next[e] != '0)) begin
        stale_next[e] = stale_next[e] - 1'b1;
      end

      // A lost end with its endpoint's last packet still queued marks that packet. A new
      // mark on the newest voided packet makes that packet count again.
      mark_set[e] = lost && !cancel[e] && (count_next[e] != '0);
      if (cancel[e]) begin
        stale_next[e] = count_next[e];
      end else if (mark_set[e] && (stale_next[e] == count_next[e])) begin
        stale_next[e] = stale_next[e] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      queued <= '0;
    end else begin
      queued <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < EP_NUM; e++) begin
      if (commit && (commit_ep == 4'(e))) begin
        last_page[e] <= commit_page;
      end
    end
  end

  // marks
  always_ff @(posedge clk) begin
    if (rst || flush || resetting) begin
      end_after <= '0;
      stale <= '0;
    end else begin
      if (commit) begin
        end_after[commit_page] <= 1'b0;
      end
      if (start) begin
        end_after[start_page] <= 1'b0;
      end
      if (lost_last && mark_set[lost_last_ep]) begin
        end_after[last_page[lost_last_ep]] <= 1'b1;
      end
      stale <= stale_next;
    end
  end

  // oldest end owed and newest end open
  always_ff @(posedge clk) begin
    if (rst || flush || resetting) begin
      owed <= '0;
      open <= '0;
    end else begin
      for (int unsigned e = 0; e < EP_NUM; e++) begin
        logic started;
        logic lost;
        started = start && (start_ep == 4'(e));
        lost = lost_last && (lost_last_ep == 4'(e));

        if (cancel[e]) begin
          owed[e] <= 1'b0;
          open[e] <= 1'b0;
        end else begin
          if (take && (take_ep == 4'(e))) begin
            owed[e] <= 1'b0;
          end
          if ((lost && !mark_set[e]) || (started && start_marked)) begin
            owed[e] <= 1'b1;
          end

          if (lost) begin
            open[e] <= 1'b1;
          end else if (boundary[e] || (commit && (commit_ep == 4'(e)))) begin
            open[e] <= 1'b0;
          end
        end
      end
    end
  end

  // A later commit closes the oldest end too, because it follows that end.
  always_comb begin
    for (int unsigned e = 0; e < EP_NUM; e++) begin
      waiting[e] = open[e];
      hold[e] = owed[e] && open[e] && (queued[e] == '0);
      due[e] = owed[e] && (!open[e] || (queued[e] != '0));
    end
  end

endmodule
