// nj_face_drain_tb_pkg: shared definitions of the nj_axi_face_drain bench: the bench's own
// layout of the unit's opaque payloads, the knobs of the manager and subordinate models,
// the run's counts and the error counter.
//
// Payload layout (the unit passes these bits unchanged): every AW/AR payload carries the
// transaction's tag (reset epoch and sequence number) in its low bits, an AR payload also
// its burst length (the unit has no AR length port); B carries the tag and a response
// code; R carries the tag, the beat index and a response code, above them random data.
package nj_face_drain_tb_pkg;

  localparam int unsigned EpochBits = 8;
  localparam int unsigned SeqBits = 16;
  localparam int unsigned TagBits = EpochBits + SeqBits;
  localparam int unsigned LenBits = 4;
  localparam int unsigned ArLenLsb = TagBits;
  localparam int unsigned RespBits = 2;
  localparam int unsigned BRespLsb = TagBits;
  localparam int unsigned BMetaBits = TagBits + RespBits;
  localparam int unsigned RBeatBits = 8;
  localparam int unsigned RBeatLsb = TagBits;
  localparam int unsigned RRespLsb = RBeatLsb + RBeatBits;
  localparam int unsigned RMetaBits = RRespLsb + RespBits;
  localparam int unsigned AxMetaBits = TagBits + LenBits;
  // Widest random field a model draws (data, payloads).
  localparam int unsigned RandBits = 1024;
  // Errors after which the run stops.
  localparam int unsigned MaxErrors = 20;

  typedef struct packed {
    logic [EpochBits-1:0] epoch;
    logic [SeqBits-1:0]   seq;
  } tag_t;

  // Manager model: percent chances per cycle and the W ordering choices.
  typedef struct packed {
    logic [7:0] aw_pct;       // create a write / present its AW
    logic [7:0] w_pct;        // present a W beat
    logic [7:0] ar_pct;       // create a read / present its AR
    logic [7:0] b_ready_pct;
    logic [7:0] r_ready_pct;
    logic       w_lead;       // a W burst may start before its AW is presented
    logic [7:0] aw_ahead;     // writes with W incomplete beyond the one in progress
  } mgr_knobs_t;

  // Subordinate model: ready chances, dependencies and answer timing.
  typedef struct packed {
    logic [7:0] aw_pct;
    logic [7:0] w_pct;
    logic [7:0] ar_pct;
    logic       aw_wait_w;    // AWREADY only once the AW's W burst is valid or done
    logic       w_wait_aw;    // WREADY only for bursts whose AW was accepted
    logic [7:0] long_pct;     // answers with a latency of 150 to 700 cycles
    logic [7:0] err_pct;      // B / R with an error response
    logic [7:0] gap_pct;      // cycles without a B / R beat although one is due
  } sub_knobs_t;

  // Counts of one run (one parameter set is active per run).
  typedef struct {
    longint unsigned aw;             // handshakes passed in normal mode
    longint unsigned w_beats;
    longint unsigned ar;
    longint unsigned r_beats;
    longint unsigned b;
    longint unsigned m_wr_done;      // writes completed at the manager (B)
    longint unsigned m_rd_done;      // reads completed at the manager (last R)
    longint unsigned drains;
    longint unsigned drains_busy;    // drains with busy_o high at least one cycle
    longint unsigned por_resets;
    longint unsigned por_in_drain;
    longint unsigned held_aw;        // AW presented, not accepted at the switch
    longint unsigned held_ar;
    longint unsigned abs_r;          // R beats absorbed in drain mode
    longint unsigned abs_b;
    longint unsigned owed_beats;     // W beats sent in drain mode
    longint unsigned owed_bursts;    // W bursts completed in drain mode
    longint unsigned partial_bursts; // bursts begun in normal mode, ended in drain mode
    longint unsigned w_pend_switch;  // W beat presented, not accepted at the switch
    longint unsigned open_ar_switch; // ARs open at the switch (sum over drains)
    longint unsigned open_b_switch;
    longint unsigned gate_closed;    // cycles an AW waited at MaxWrOpen
    longint unsigned w_held_back;    // cycles a W beat waited for its AW's AWVALID
    longint unsigned w_ahead_aw_hs;  // W beats at the face before their AW's handshake
    longint unsigned mgr_w_first;    // cycles the manager showed W before its AW
    longint unsigned busy_cycles;
    longint unsigned max_drain;      // longest drain (cycles with the system reset low)
    longint unsigned txn_after_last; // handshakes at the face after the last release
  } stats_t;

  stats_t stats;
  int unsigned errors;

  function automatic void err(string msg);
    $display("ERROR t=%0t: %s", $time, msg);
    errors++;
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors (stopped)", errors);
      $fatal(1);
    end
  endfunction

  // RandBits random bits (the caller takes the low ones it needs).
  function automatic logic [RandBits-1:0] rand_bits(nj_tb_rand_pkg::nj_tb_rand rng);
    logic [RandBits-1:0] v;
    for (int i = 0; i < RandBits / 64; i++) v[i*64+:64] = rng.next64();
    return v;
  endfunction

endpackage
