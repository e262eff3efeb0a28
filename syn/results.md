# Synthesis and placement results, large build, ASAP7

Written by syn/report.py from the outputs of make synth.

Slow corner (SS RVT), 2083 ps clock on data pins, reset excluded.
Early slack is taken on the synthesized netlist, with no buffering, and
buffered slack after floorplan, global placement and the resizer's repair,
with placement parasitics. Cells include the fakeregfile macros, area is
in square micrometres and counts the macros. Bits are those stored in
arrays over 4,096 bits against the bits of the tiles holding them. The
worst path's cells count every cell from the launching register or tile
to the endpoint, with buffers and inverters in parentheses.

| Unit | Size | Revision | Cells | Macros | Bits / tile bits | Area | Early slack (ps) | Buffered slack (ps) | Worst path cells | Worst path fanout |
|---|---|---|---|---|---|---|---|---|---|---|
| bmj_stats | full | 1e10849 | 20,202 | 0 | 0 / 0 | 2,896 | 840.5 | 676.0 | 16 (9) | 62 |
| bmj_rx_parse | full | 1e10849 | 39,679 | 64 | 524,288 / 524,288 | 23,592 | 629.5 | 213.3 | 25 (3) | 38 |
| bmj_exc | full | 1e10849 | 32,224 | 4 | 32,768 / 32,768 | 5,571 | 1020.6 | 638.4 | 18 (15) | 35 |
| bmj_tx_compute | full | 1b98809 | failed: placement failed, exit 2 | | | | | | | |
| bmj_dma | full | 1b98809 | 93,510 | 20 | 131,584 / 163,840 | 17,933 | 29.9 | -515.3 | 45 (28) | 37 |
| bmj_rx_tcp | full | 1b98809 | not finished | | | | | | | |
| bmj_timer | full | ? | not run | | | | | | | |
| bmj_tx_sched | full | ? | not run | | | | | | | |
| bmj_conn | full | ? | not run | | | | | | | |
| bmj_rx_place | full | ? | not run | | | | | | | |
| bmj_lookup | full | ? | not run | | | | | | | |
| bmj_host | full | ? | not run | | | | | | | |
| bmj_ctx | full | ? | not run | | | | | | | |
| bmj_tx_build | full | ? | not run | | | | | | | |
