// nj_core_wb: late write-back arbiter of the integer core.
//
// Fixed priority: data-port response (cannot wait), multiplier, divider, stream
// configuration read, sync path. Combinational grant from registered source valids; the
// winner writes register file port 1, feeds the decode bypass and releases its scoreboard
// entry in the same cycle. A sync response with discard releases its entry without a
// register write. Exactly one source is granted per cycle; the others hold their result.
module nj_core_wb (
    // data-port response (highest priority, no ready)
    input  logic        lsu_valid_i,
    input  logic [ 4:0] lsu_rd_i,
    input  logic [31:0] lsu_data_i,
    // multiplier
    input  logic        mul_valid_i,
    output logic        mul_ready_o,
    input  logic [ 4:0] mul_rd_i,
    input  logic [31:0] mul_data_i,
    // divider
    input  logic        div_valid_i,
    output logic        div_ready_o,
    input  logic [ 4:0] div_rd_i,
    input  logic [31:0] div_data_i,
    // stream configuration read
    input  logic        scfg_valid_i,
    output logic        scfg_ready_o,
    input  logic [ 4:0] scfg_rd_i,
    input  logic [31:0] scfg_data_i,
    // sync path (after the skid buffer)
    input  logic        sync_valid_i,
    output logic        sync_ready_o,
    input  logic [ 4:0] sync_rd_i,
    input  logic [31:0] sync_data_i,
    input  logic        sync_discard_i,
    // register file write and scoreboard release
    output logic        rf_we_o,
    output logic [ 4:0] rf_rd_o,
    output logic [31:0] rf_data_o,
    output logic        release_o,
    output logic [ 4:0] release_rd_o
);

  always_comb begin : proc_arbiter
    mul_ready_o  = 1'b0;
    div_ready_o  = 1'b0;
    scfg_ready_o = 1'b0;
    sync_ready_o = 1'b0;
    rf_we_o      = 1'b0;
    rf_rd_o      = lsu_rd_i;
    rf_data_o    = lsu_data_i;
    if (lsu_valid_i) begin
      rf_we_o = 1'b1;
    end else if (mul_valid_i) begin
      mul_ready_o = 1'b1;
      rf_we_o     = 1'b1;
      rf_rd_o     = mul_rd_i;
      rf_data_o   = mul_data_i;
    end else if (div_valid_i) begin
      div_ready_o = 1'b1;
      rf_we_o     = 1'b1;
      rf_rd_o     = div_rd_i;
      rf_data_o   = div_data_i;
    end else if (scfg_valid_i) begin
      scfg_ready_o = 1'b1;
      rf_we_o      = 1'b1;
      rf_rd_o      = scfg_rd_i;
      rf_data_o    = scfg_data_i;
    end else if (sync_valid_i) begin
      sync_ready_o = 1'b1;
      rf_we_o      = !sync_discard_i;
      rf_rd_o      = sync_rd_i;
      rf_data_o    = sync_data_i;
    end
  end

  assign release_o = rf_we_o || (sync_valid_i && sync_ready_o);
  assign release_rd_o = rf_rd_o;

endmodule
