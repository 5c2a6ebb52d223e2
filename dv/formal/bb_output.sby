# LLR output ordering, accounting, latency, progress and hold at skid depths 4 and 2
[tasks]
order4 abc
latency4 abc
progress4 abc
hold4 hold
order2 abc
latency2 abc
progress2 abc
hold2 hold

[options]
abc: mode bmc
hold: mode prove
timeout 1800
order4: depth 19
latency4: depth 19
progress4: depth 24
order2: depth 17
latency2: depth 19
progress2: depth 21

[engines]
# bmc3 runs on CaDiCaL (-c), which takes latency2 to depth 19 about five
# times faster than the default solver. A failing abc run leaves no readable
# trace here, so rerun that task with smtbmc yices to get the VCD.
abc: abc bmc3 -c
hold: abc pdr

[script]
order4: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_ORDER --top bb_output_formal -G SKID_DEPTH=4 bb_pkg.sv bb_ram_1r1w.sv bb_output.sv bb_output_formal.sv
latency4: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_LATENCY --top bb_output_formal -G SKID_DEPTH=4 bb_pkg.sv bb_ram_1r1w.sv bb_output.sv bb_output_formal.sv
progress4: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_PROGRESS --top bb_output_formal -G SKID_DEPTH=4 bb_pkg.sv bb_ram_1r1w.sv bb_output.sv bb_output_formal.sv
hold4: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_HOLD --top bb_output_formal -G SKID_DEPTH=4 bb_pkg.sv bb_ram_1r1w.sv bb_output.sv bb_output_formal.sv
order2: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_ORDER --top bb_output_formal -G SKID_DEPTH=2 bb_pkg.sv bb_ram_1r1w.sv bb_output.sv bb_output_formal.sv
latency2: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_LATENCY --top bb_output_formal -G SKID_DEPTH=2 bb_pkg.sv bb_ram_1r1w.sv bb_output.sv bb_output_formal.sv
progress2: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_PROGRESS --top bb_output_formal -G SKID_DEPTH=2 bb_pkg.sv bb_ram_1r1w.sv bb_output.sv bb_output_formal.sv
hold2: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_HOLD --top bb_output_formal -G SKID_DEPTH=2 bb_pkg.sv bb_ram_1r1w.sv bb_output.sv bb_output_formal.sv
prep -top bb_output_formal

[files]
rtl/bb_pkg.sv
rtl/bb_ram_1r1w.sv
rtl/bb_output.sv
dv/formal/bb_output_formal.sv
