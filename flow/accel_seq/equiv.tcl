# Equivalence of two versions of one top: the reference (gold) and the working tree (gate).
# Both are read as synthesis reads them, flattened, memories as flops; Yosys's equiv_simple
# and equiv_induct must prove every equivalence point or the script fails.
# Environment: EQUIV_GOLD_FILELIST, EQUIV_GATE_FILELIST (file lists, read with -F), EQUIV_TOP.
set top $::env(EQUIV_TOP)

foreach {side filelist} [list gold $::env(EQUIV_GOLD_FILELIST) gate $::env(EQUIV_GATE_FILELIST)] {
  yosys design -reset
  yosys read_slang -F $filelist --top $top
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten
  yosys memory
  yosys opt_clean
  yosys rename $top $side
  yosys design -stash ${side}_design
}

yosys design -copy-from gold_design -as gold gold
yosys design -copy-from gate_design -as gate gate
# Asynchronous resets as synchronous ones, which the equivalence passes take.
yosys async2sync
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 2
yosys equiv_induct -seq 2
yosys equiv_status -assert
