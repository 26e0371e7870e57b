# Elaboration check: reads the whole design and fails on a latch, a
# combinational loop, an undriven net or a net with several drivers.
yosys read_slang -f rtl/ozp_pka.f --top ozp_pka
yosys hierarchy -check -top ozp_pka
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_*
yosys check -assert -noinit
