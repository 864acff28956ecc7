[options]
mode prove
timeout 500
depth 12

[engines]
smtbmc yices

[sizes]
MAX_NODES = 8
NODE_W = 3
NODE_CNT_W = 4

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/core/yr_tree_mask.sv formal/tree_mask/yr_tree_mask_fv.sv --top yr_tree_mask_fv
prep -top yr_tree_mask_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/core/yr_tree_mask.sv rtl/core/yr_tree_mask.sv
formal/tree_mask/yr_tree_mask_fv.sv formal/tree_mask/yr_tree_mask_fv.sv
