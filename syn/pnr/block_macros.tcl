# Synthesis hook (SYNTH_CANONICALIZE_TCL) of a layout that places other partitions as
# macros (nj_fpss, nj_dma): each instance of a block of NJ_BLOCKS, elaborated from the RTL,
# becomes the cell of that block's abstract (its Liberty timing model in NJ_BLOCK_LIBS,
# the WC corner), and the block's RTL modules are dropped. The slang front end cannot
# import the blocks as black boxes here: it gives a black box all the block's parameters,
# which the abstract's cell does not have. The synchronizer chains are then kept as in every
# synthesis (syn/part/sync_keep.tcl).
read_liberty -overwrite -setattr liberty_cell -lib {*}$::env(NJ_BLOCK_LIBS)
foreach block $::env(NJ_BLOCKS) {
  foreach mod [tee -q -s result.string select -list-mod "${block}\$*"] {
    chtype -map $mod $block
  }
}
hierarchy -top $::env(DESIGN_NAME)
source [file join [file dirname [info script]] .. part sync_keep.tcl]
