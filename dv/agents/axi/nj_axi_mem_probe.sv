// nj_axi_mem_probe: what a SoC memory model (nj_axi_mem_agent) tells the rest of the bench
// about its traffic, through one query function: the host agent serves the host program's
// memory queries with it (mailbox kinds NJ_HOST_MEM_QUERY and NJ_HOST_MEM_WAIT) and the
// Q-channel agent checks, at every accept, that no request is open at the SoC.
// Cycles are the memory's SoC cycles (its own count); NoCycle stands for "none yet" or, for
// an answer, "still unanswered". The mark is the last assertion of the cluster's SoC-side
// system reset by an ndmreset (set by the environment through mark()).
virtual class nj_axi_mem_probe;
  localparam longint unsigned NoCycle = '1;
  // Query items (the host program's NJ_MEM_Q_* codes, nj_host_env.h).
  localparam int unsigned QArCycle = 0;  // last AR handshake at addr
  localparam int unsigned QRCycle = 1;  // last R beat of that AR's burst
  localparam int unsigned QAwCycle = 2;  // last AW handshake at addr
  localparam int unsigned QBCycle = 3;  // B handshake of that AW's burst
  localparam int unsigned QNow = 4;  // the memory's present cycle
  localparam int unsigned QOpen = 5;  // ARs without their last R plus AWs without their B
  localparam int unsigned QWStrbSinceMark = 6;  // W beats with a WSTRB bit set since the mark
  localparam int unsigned QWZeroSinceMark = 7;  // W beats with WSTRB 0 since the mark
  localparam int unsigned QWord = 8;  // the 32-bit word at addr (little endian)
  localparam int unsigned QMarkCycle = 9;  // cycle of the mark
  localparam int unsigned QMarkRdOpen = 10;  // ARs without their last R at the mark
  localparam int unsigned QMarkWrOpen = 11;  // AWs without their B at the mark
  localparam int unsigned QMarkWOwed = 12;  // AWs whose W burst was incomplete at the mark
  localparam int unsigned QMarkWWaiting = 13;  // 1: a W beat waited, not accepted, at the mark

  pure virtual function longint unsigned query(int unsigned item, bit [31:0] addr);
  pure virtual function void mark();
  pure virtual function string probe_name();
endclass
