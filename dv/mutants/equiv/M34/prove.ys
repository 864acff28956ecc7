# Gold and mutant sequence tables, each flattened. The RAM macros and the block-table cache are
# kept as black boxes of the same name in both, so equiv_make merges each pair and must prove its
# inputs equal. The mutant does not touch the cache, whose inputs are all ports of the table.
read_slang -D SYNTHESIS -D WRAP_NAME=gold_w -D WRAP_INNER=@UNIT@ -I rtl/include --blackboxed-module yr_bt_cache @BLACKBOX@ @FILES@ @GOLD@ @WRAP@ --top gold_w
hierarchy -top gold_w
proc
flatten
memory -nomap
memory_map
opt -fast
async2sync
opt_clean
design -stash gold

read_slang -D SYNTHESIS -D WRAP_NAME=gate_w -D WRAP_INNER=@UNIT@_mutant -I rtl/include --blackboxed-module yr_bt_cache @BLACKBOX@ @FILES@ @GATE@ @WRAP@ --top gate_w
hierarchy -top gate_w
proc
flatten
memory -nomap
memory_map
opt -fast
async2sync
opt_clean
design -stash gate

# Pair every signal of the same name except the mutated register and the unmasked answer
design -copy-from gold -as gold_w gold_w
design -copy-from gate -as gate_w gate_w
equiv_make -blacklist @DIR@/blacklist.txt gold_w gate_w equiv

# Let the shared macro outputs take any value, then prove every pair by induction
cutpoint equiv/t:fakeram* equiv/t:fakeregfile* equiv/t:yr_bt_cache
equiv_struct equiv
equiv_induct -seq 1 equiv
equiv_status -assert equiv
