# Elaboration check of the build named by ALN_FILELIST
set filelist $::env(ALN_FILELIST)
yosys read_slang -f $filelist --top aln_top
yosys hierarchy -top aln_top
yosys proc
yosys flatten
yosys opt_clean
# A latch, a combinational loop, an undriven or a multiply driven net fails
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert
