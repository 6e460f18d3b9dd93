# nj_dma_cdc_bridge at DataWidth 512 (edge_main), Depth 8 and RDepth 16 (nj_dma's instance), the
# RTL FIFOs, two free clocks (multiclock on), synchronizers with metastability (the formal
# model dv/formal/nj_tech_sync.sv), both domain resets from one pin through reset
# synchronizers. First, on the bridge alone, the fan-in cone of every face valid and ready
# (through logic, up to flops) is its FIFO's flag flop alone (PortFlags): no logic, no port
# and no other flop, the flop clocked by the face's clock. Then the proof: every face flag
# equals the flag flop its FIFO pushes or pops with, the FIFO's push and pop are the face
# handshakes, and each flag changes only in steps in which its own clock is high; the valids
# are low in their face's reset and held until ready with a stable payload (first and
# last bits of each field), no overflow or underflow of each FIFO assumed (what the
# cdc_fifo_* proofs prove). No interface rule assumed. Unbounded (k-induction). Run from
# the repository root:
#   sby -f dv/formal/dma_cdc_bridge_flags_em.sby -d build/formal/dma_cdc_bridge_flags_em
[options]
mode prove
multiclock on
depth 4

[engines]
smtbmc yices

[script]
read_verilog -formal -sv nj_formal_meta_sample.sv
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_dma_pkg.sv nj_tech_sync.sv nj_rst_sync.sv nj_cdc_fifo.sv nj_dma_cdc_bridge.sv --top nj_dma_cdc_bridge -G DataWidth=512
prep -top nj_dma_cdc_bridge
flatten
splitnets
opt_clean
select -set ffq t:$aldff t:$adff t:$dff t:$ff t:$mem_v2 %u %u %u %u %x:+[Q,RD_DATA] w:* %i
select -set cone o:aw_ready_o %ci*:-$aldff,$adff,$dff,$ff,$mem_v2
select -assert-none @cone i:* %i
select -assert-none @cone t:* %i
select -assert-none @cone @ffq %i w:u_aw_fifo.gen_src_ready_reg.src_ready_q %d
select -assert-count 1 @cone w:u_aw_fifo.gen_src_ready_reg.src_ready_q %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i w:clk_i %co1:+[CLK] %i
select -set cone o:w_ready_o %ci*:-$aldff,$adff,$dff,$ff,$mem_v2
select -assert-none @cone i:* %i
select -assert-none @cone t:* %i
select -assert-none @cone @ffq %i w:u_w_fifo.gen_src_ready_reg.src_ready_q %d
select -assert-count 1 @cone w:u_w_fifo.gen_src_ready_reg.src_ready_q %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i w:clk_i %co1:+[CLK] %i
select -set cone o:ar_ready_o %ci*:-$aldff,$adff,$dff,$ff,$mem_v2
select -assert-none @cone i:* %i
select -assert-none @cone t:* %i
select -assert-none @cone @ffq %i w:u_ar_fifo.gen_src_ready_reg.src_ready_q %d
select -assert-count 1 @cone w:u_ar_fifo.gen_src_ready_reg.src_ready_q %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i w:clk_i %co1:+[CLK] %i
select -set cone o:b_valid_o %ci*:-$aldff,$adff,$dff,$ff,$mem_v2
select -assert-none @cone i:* %i
select -assert-none @cone t:* %i
select -assert-none @cone @ffq %i w:u_b_fifo.gen_dst_valid_reg.dst_valid_q %d
select -assert-count 1 @cone w:u_b_fifo.gen_dst_valid_reg.dst_valid_q %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i w:clk_i %co1:+[CLK] %i
select -set cone o:r_valid_o %ci*:-$aldff,$adff,$dff,$ff,$mem_v2
select -assert-none @cone i:* %i
select -assert-none @cone t:* %i
select -assert-none @cone @ffq %i w:u_r_fifo.gen_dst_valid_reg.dst_valid_q %d
select -assert-count 1 @cone w:u_r_fifo.gen_dst_valid_reg.dst_valid_q %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i w:clk_i %co1:+[CLK] %i
select -set cone o:soc_aw_valid_o %ci*:-$aldff,$adff,$dff,$ff,$mem_v2
select -assert-none @cone i:* %i
select -assert-none @cone t:* %i
select -assert-none @cone @ffq %i w:u_aw_fifo.gen_dst_valid_reg.dst_valid_q %d
select -assert-count 1 @cone w:u_aw_fifo.gen_dst_valid_reg.dst_valid_q %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i w:soc_clk_i %co1:+[CLK] %i
select -set cone o:soc_w_valid_o %ci*:-$aldff,$adff,$dff,$ff,$mem_v2
select -assert-none @cone i:* %i
select -assert-none @cone t:* %i
select -assert-none @cone @ffq %i w:u_w_fifo.gen_dst_valid_reg.dst_valid_q %d
select -assert-count 1 @cone w:u_w_fifo.gen_dst_valid_reg.dst_valid_q %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i w:soc_clk_i %co1:+[CLK] %i
select -set cone o:soc_ar_valid_o %ci*:-$aldff,$adff,$dff,$ff,$mem_v2
select -assert-none @cone i:* %i
select -assert-none @cone t:* %i
select -assert-none @cone @ffq %i w:u_ar_fifo.gen_dst_valid_reg.dst_valid_q %d
select -assert-count 1 @cone w:u_ar_fifo.gen_dst_valid_reg.dst_valid_q %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i w:soc_clk_i %co1:+[CLK] %i
select -set cone o:soc_b_ready_o %ci*:-$aldff,$adff,$dff,$ff,$mem_v2
select -assert-none @cone i:* %i
select -assert-none @cone t:* %i
select -assert-none @cone @ffq %i w:u_b_fifo.gen_src_ready_reg.src_ready_q %d
select -assert-count 1 @cone w:u_b_fifo.gen_src_ready_reg.src_ready_q %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i w:soc_clk_i %co1:+[CLK] %i
select -set cone o:soc_r_ready_o %ci*:-$aldff,$adff,$dff,$ff,$mem_v2
select -assert-none @cone i:* %i
select -assert-none @cone t:* %i
select -assert-none @cone @ffq %i w:u_r_fifo.gen_src_ready_reg.src_ready_q %d
select -assert-count 1 @cone w:u_r_fifo.gen_src_ready_reg.src_ready_q %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i
select -assert-count 1 @cone %ci1:+[Q] t:* %i w:soc_clk_i %co1:+[CLK] %i
design -reset
read_verilog -formal -sv nj_formal_meta_sample.sv
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_dma_pkg.sv nj_tech_sync.sv nj_rst_sync.sv nj_cdc_fifo.sv nj_dma_cdc_bridge.sv nj_dma_cdc_bridge_formal.sv --top nj_dma_cdc_bridge_formal -G DataWidth=512 -G Group=1
prep -top nj_dma_cdc_bridge_formal
memory_map

[files]
dv/formal/nj_formal_meta_sample.sv
dv/formal/nj_tech_sync.sv
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/dma/nj_dma_pkg.sv
rtl/common/nj_rst_sync.sv
rtl/common/nj_cdc_fifo.sv
rtl/dma/nj_dma_cdc_bridge.sv
dv/formal/nj_dma_cdc_bridge_formal.sv
