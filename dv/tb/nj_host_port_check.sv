// nj_host_port_check: checker of the answers the cluster's host slave (s_axi) gives the host
// agent, on every SoC cycle of the run, whichever agent task drives the port.
//
// It keeps, per ID and in handshake order, every AR accepted without its last R beat and
// every AW accepted without its B, and counts the W beats given to each AW (W bursts in AW
// order; a W burst completed before its AW handshake is kept until that AW). It fails the
// test (errors) on an R or B without an outstanding request of its ID, an R beat whose RLAST
// is not exactly on beat ARLEN + 1, a B before its write's last W beat, a presented RVALID
// or BVALID withdrawn before its handshake, and an RID, RDATA, RRESP, RLAST (BID, BRESP)
// that changes while its valid waits for ready. Answers are owed across an ndmreset (the
// SoC is not reset by it): only the port's own reset (the SoC reset pins, a reset request
// of the host program) clears the tables.
// The agent removes the request of an access that timed out (abandon_read, abandon_write:
// the time-out is its error), so a later answer of that ID is checked against the later
// requests. final_check reports what is still unanswered when the host program returns.
// Timing: handshakes and levels sampled at the falling edge, as the agents drive them.
class nj_host_port_check;
  virtual nj_axi_if #(.DW(64), .IW(4)) vif;
  int unsigned errors = 0;
  int unsigned r_beats = 0;
  int unsigned b_resps = 0;
  int unsigned r_withdrawn = 0;
  int unsigned b_withdrawn = 0;
  // SoC cycles since the start; the cycle RVALID last rose and the cycle of its last
  // withdrawal (for the figures of the tests that hold RREADY low).
  longint unsigned cycle = 0;
  longint unsigned r_rise_cycle = 0;
  longint unsigned r_withdrawn_cycle = 0;

  typedef struct {
    bit [3:0] id;
    int unsigned beats;
    int unsigned got;
  } burst_t;

  burst_t rd_open[$];
  burst_t wr_open[$];
  int unsigned w_early[$];
  int unsigned w_partial = 0;

  // The answer presented and not taken in the last cycle.
  bit r_wait = 1'b0;
  bit [3:0] r_id;
  bit [63:0] r_data;
  bit [1:0] r_resp;
  bit r_last;
  bit b_wait = 1'b0;
  bit [3:0] b_id;
  bit [1:0] b_resp;
  bit r_valid_q = 1'b0;

  function new(
  virtual nj_axi_if #(
  .DW(64),
  .IW(4)
  ) vif);
    this.vif = vif;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("HOST PORT ERROR: %s", msg);
  endfunction

  function void clear();
    rd_open.delete();
    wr_open.delete();
    w_early.delete();
    w_partial = 0;
    r_wait = 1'b0;
    b_wait = 1'b0;
    r_valid_q = 1'b0;
  endfunction

  // Index of the oldest open entry of id in q, -1 for none.
  function int oldest(ref burst_t q[$], input bit [3:0] id);
    foreach (q[i]) begin
      if (q[i].id == id) return i;
    end
    return -1;
  endfunction

  function void abandon_read(bit [3:0] id);
    int i = oldest(rd_open, id);
    if (i >= 0) rd_open.delete(i);
  endfunction

  function void abandon_write(bit [3:0] id);
    int i = oldest(wr_open, id);
    if (i >= 0) wr_open.delete(i);
  endfunction

  // Open entries of one direction with ID id (outstanding reads or writes).
  function int unsigned open_count(bit write, bit [3:0] id);
    int unsigned n = 0;
    if (write) begin
      foreach (wr_open[i]) if (wr_open[i].id == id) n++;
    end else begin
      foreach (rd_open[i]) if (rd_open[i].id == id) n++;
    end
    return n;
  endfunction

  // An answer presented in the last cycle and not taken must still be presented, unchanged.
  function void check_held();
    if (r_wait) begin
      if (vif.rvalid !== 1'b1) begin
        r_withdrawn++;
        r_withdrawn_cycle = cycle;
        error($sformatf("RVALID withdrawn before its handshake (RID %0d, RRESP %0d)", r_id, r_resp
              ));
      end else if (vif.rid !== r_id || vif.rdata !== r_data || vif.rresp !== r_resp ||
                   vif.rlast !== r_last) begin
        error({
              "R payload changed while RVALID waited: ",
              $sformatf(
                  "RID %0d to %0d, RRESP %0d to %0d, RLAST %0d to %0d, ",
                  r_id,
                  vif.rid,
                  r_resp,
                  vif.rresp,
                  r_last,
                  vif.rlast
              ),
              $sformatf("RDATA 0x%016h to 0x%016h", r_data, vif.rdata)
              });
      end
    end
    if (b_wait) begin
      if (vif.bvalid !== 1'b1) begin
        b_withdrawn++;
        error($sformatf("BVALID withdrawn before its handshake (BID %0d, BRESP %0d)", b_id, b_resp
              ));
      end else if (vif.bid !== b_id || vif.bresp !== b_resp) begin
        error($sformatf(
              "B payload changed while BVALID waited: BID %0d to %0d, BRESP %0d to %0d",
              b_id,
              vif.bid,
              b_resp,
              vif.bresp
              ));
      end
    end
  endfunction

  // Answers first: an R or B in the cycle of its own request's handshake is early.
  function void take_answers();
    int i;
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
      r_beats++;
      i = oldest(rd_open, vif.rid);
      if (i < 0) begin
        error($sformatf("R beat with RID %0d without an outstanding AR of that ID", vif.rid));
      end else begin
        rd_open[i].got++;
        if (vif.rlast !== (rd_open[i].got == rd_open[i].beats)) begin
          error($sformatf(
                "RID %0d: RLAST %0d on beat %0d of %0d",
                vif.rid,
                vif.rlast,
                rd_open[i].got,
                rd_open[i].beats
                ));
        end
        if (rd_open[i].got >= rd_open[i].beats) rd_open.delete(i);
      end
    end
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      b_resps++;
      i = oldest(wr_open, vif.bid);
      if (i < 0) begin
        error($sformatf("B with BID %0d without an outstanding AW of that ID", vif.bid));
      end else begin
        if (wr_open[i].got < wr_open[i].beats) begin
          error($sformatf(
                "BID %0d: B after %0d of the write's %0d W beats",
                vif.bid,
                wr_open[i].got,
                wr_open[i].beats
                ));
        end
        wr_open.delete(i);
      end
    end
  endfunction

  // The oldest AW whose W burst is incomplete, -1 for none.
  function int w_owner();
    foreach (wr_open[i]) begin
      if (wr_open[i].got < wr_open[i].beats) return i;
    end
    return -1;
  endfunction

  function void take_requests();
    burst_t e;
    int i;
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      e.id = vif.arid;
      e.beats = int'(vif.arlen) + 1;
      e.got = 0;
      rd_open.push_back(e);
    end
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      e.id = vif.awid;
      e.beats = int'(vif.awlen) + 1;
      e.got = 0;
      if (w_early.size() > 0) begin
        e.got = w_early.pop_front();
        if (e.got != e.beats) begin
          error($sformatf("AWID %0d: %0d W beats sent ahead of an AW of %0d", e.id, e.got, e.beats
                ));
        end
      end else if (w_partial > 0 && w_owner() < 0) begin
        e.got = w_partial;
        w_partial = 0;
      end
      wr_open.push_back(e);
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      i = w_owner();
      if (i >= 0) begin
        wr_open[i].got++;
      end else begin
        // A beat ahead of its AW handshake (the agent presents AW and W together).
        w_partial++;
        if (vif.wlast === 1'b1) begin
          w_early.push_back(w_partial);
          w_partial = 0;
        end
      end
    end
  endfunction

  function void sample ();
    cycle++;
    if (vif.rst_n !== 1'b1) begin
      clear();
      return;
    end
    check_held();
    if (vif.rvalid === 1'b1 && !r_valid_q) r_rise_cycle = cycle;
    r_valid_q = (vif.rvalid === 1'b1);
    take_answers();
    take_requests();
    r_wait = (vif.rvalid === 1'b1) && (vif.rready !== 1'b1);
    r_id = vif.rid;
    r_data = vif.rdata;
    r_resp = vif.rresp;
    r_last = vif.rlast;
    b_wait = (vif.bvalid === 1'b1) && (vif.bready !== 1'b1);
    b_id = vif.bid;
    b_resp = vif.bresp;
  endfunction

  task automatic run();
    forever begin
      @(negedge vif.clk);
      sample ();
    end
  endtask

  // When the host program returns: every accepted request must have been answered.
  function void final_check();
    foreach (rd_open[i]) begin
      error($sformatf(
            "read of ID %0d unanswered at the end: %0d of %0d R beats",
            rd_open[i].id,
            rd_open[i].got,
            rd_open[i].beats
            ));
    end
    foreach (wr_open[i]) begin
      error($sformatf(
            "write of ID %0d unanswered at the end (%0d of %0d W beats sent)",
            wr_open[i].id,
            wr_open[i].got,
            wr_open[i].beats
            ));
    end
  endfunction
endclass
