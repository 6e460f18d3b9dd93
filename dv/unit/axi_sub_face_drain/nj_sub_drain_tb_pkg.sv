// nj_sub_drain_tb_pkg: shared definitions of the nj_axi_sub_face_drain bench: the knobs of
// the manager, subordinate and reset-tree models, the address map of the manager's regions,
// the memories' fill values and write data (functions of address, seed and beat, so no
// model stores a burst's payload), the run's counts and the error counter.
package nj_sub_drain_tb_pkg;

  localparam int unsigned BeatBytes = 8;
  // The manager's address space: regions of one 256-beat burst, none across 4 KiB.
  localparam int unsigned RegionBytes = 2048;
  localparam int unsigned NumRegions = 64;
  localparam int unsigned MaxBeats = 256;
  localparam logic [31:0] AddrBase = 32'h4000_0000;
  // Errors after which the run stops.
  localparam int unsigned MaxErrors = 20;
  localparam longint unsigned FillKey = 64'h5bd1_e995_2f6c_1a73;
  localparam longint unsigned StrbKey = 64'h3c6e_f372_fe94_f82b;

  // Manager model (SoC side): percent chances per cycle.
  typedef struct packed {
    logic [7:0] aw_pct;       // create a write / present its AW
    logic [7:0] w_pct;        // present a W beat (gaps otherwise)
    logic [7:0] ar_pct;       // create a read / present its AR
    logic [7:0] b_ready_pct;
    logic [7:0] r_ready_pct;
    logic       w_lead;       // a W burst may be presented before its AW
    logic       coupled;      // single-beat writes, AW and W presented together, the next
                              // write once both have their handshake
    logic [7:0] long_pct;     // bursts of 64 to 256 beats
  } mgr_knobs_t;

  // Subordinate model (bridge side): ready chances, outstanding limit, answer timing.
  typedef struct packed {
    logic [7:0] aw_pct;
    logic [7:0] w_pct;
    logic [7:0] ar_pct;
    logic [7:0] max_out;      // transactions per direction accepted and not answered
    logic [7:0] lat_max;      // latency from the last W beat / AR to the answer
    logic [7:0] long_pct;     // answers with a latency of 100 to 600 cycles
    logic [7:0] err_pct;      // B / R burst with error responses
    logic [7:0] gap_pct;      // cycles without a B / R beat although one is due
    logic       junk;         // in drain mode, random values on every response signal
  } sub_knobs_t;

  // Reset-tree model: per drain.
  typedef struct packed {
    logic [3:0] rst_dly;      // drain cycles before the bridge's reset asserts
    logic [1:0] tail;         // cycles with open_o low before drain_i falls, less one
  } rst_knobs_t;

  // Counts of one run (one parameter set is active per run).
  typedef struct {
    longint unsigned aw;              // handshakes passed in normal mode
    longint unsigned w_beats;
    longint unsigned ar;
    longint unsigned r_beats;
    longint unsigned b;
    longint unsigned b_err_pass;      // SLVERR / DECERR B passed from the bridge
    longint unsigned r_err_pass;      // SLVERR / DECERR R beats passed from the bridge
    longint unsigned wr_done;         // writes answered at the manager
    longint unsigned rd_done;         // reads answered at the manager
    longint unsigned r_data_checked;  // OKAY R beats compared with the manager's memory
    longint unsigned long_bursts;     // bursts of 256 beats answered
    longint unsigned drains;
    longint unsigned drains_rd_open;  // drains entered with an AR open
    longint unsigned drains_wr_open;  // with an AW open
    longint unsigned drains_w_owed;   // with W beats owed
    longint unsigned drains_w_part;   // with a W burst begun
    longint unsigned drains_w_reg_wait;  // with a W beat in the register waiting for its AW
    longint unsigned drains_r_part;   // with an R burst begun
    longint unsigned drains_b_held;   // with a B presented and not taken
    longint unsigned drains_r_held;   // with an R beat presented and not taken
    longint unsigned drains_idle;     // with nothing open
    longint unsigned drains_limit;    // with MaxRdOpen ARs or MaxWrOpen AWs open
    longint unsigned drain_b;         // B answered in drain mode
    longint unsigned drain_b_err;     // of them SLVERR made by the unit
    longint unsigned drain_r;         // R beats answered in drain mode
    longint unsigned drain_r_err;     // of them SLVERR made by the unit
    longint unsigned drain_w;         // W beats taken and dropped in drain mode
    longint unsigned max_drain;       // longest drain, cycles
    longint unsigned ar_gate;         // cycles an AR waited at MaxRdOpen
    longint unsigned aw_gate;         // cycles an AW waited at MaxWrOpen
    longint unsigned w_wait;          // normal cycles the registered W beat waited for its AW
    longint unsigned w_ahead;         // W beats taken in normal mode before their AW handshake
    longint unsigned w_with_aw;       // W beats taken in the cycle of their AW handshake
    longint unsigned w_ahead_drain;   // W beats taken in drain mode before their AW handshake
    longint unsigned w_reg_after_drain;  // drains ended with a W beat in the register
    longint unsigned w_carried;       // of them forwarded to the bridge after the release
    longint unsigned r_carried_checked;  // R beats data-checked on words of such beats
    longint unsigned perf_cycles;     // throughput phase: cycles measured
    longint unsigned perf_aw;         // and in them AW, SoC W, bridge W and B handshakes
    longint unsigned perf_w;
    longint unsigned perf_bridge_w;
    longint unsigned perf_b;
    longint unsigned mgr_w_first;     // cycles the manager showed W before its AW handshake
    longint unsigned por_resets;
    longint unsigned por_traffic;     // power-on resets with something open
    longint unsigned por_in_drain;    // power-on resets in drain mode with something open
    longint unsigned junk_drains;     // drains with random values from the bridge side
  } stats_t;

  stats_t stats;
  int unsigned errors;
  // The throughput phase's measurement window (the checker counts while it is set).
  bit perf_on;
  // Words of W beats carried over a drain in the register and forwarded after the release
  // (marked by the checker, taken over by the manager at the write's B).
  bit carried_words[longint unsigned];

  function automatic void err(string msg);
    $display("ERROR t=%0t: %s", $time, msg);
    errors++;
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors (stopped)", errors);
      $fatal(1);
    end
  endfunction

  // A word of memory never written (both memories start from it).
  function automatic logic [63:0] fill_word(longint unsigned word_addr);
    return nj_tb_rand_pkg::mix64(word_addr ^ FillKey);
  endfunction

  // Data and strobes of beat `beat` of the write with seed `seed`.
  function automatic logic [63:0] wr_data(longint unsigned seed, int unsigned beat);
    return nj_tb_rand_pkg::mix64(seed + longint'(beat) * nj_tb_rand_pkg::GoldenGamma);
  endfunction

  function automatic logic [7:0] wr_strb(longint unsigned seed, int unsigned beat, logic full);
    logic [63:0] h;
    h = nj_tb_rand_pkg::mix64(seed ^ StrbKey ^ longint'(beat));
    return full ? 8'hff : h[7:0];
  endfunction

  // Bytes of new where strb is set, the others of old.
  function automatic logic [63:0] merge(logic [63:0] old, logic [63:0] new_data, logic [7:0] strb);
    logic [63:0] v;
    for (int i = 0; i < BeatBytes; i++) begin
      v[i*8+:8] = strb[i] ? new_data[i*8+:8] : old[i*8+:8];
    end
    return v;
  endfunction

endpackage
