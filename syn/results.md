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
| bmj_tx_compute | full | 1e10849 | not finished | | | | | | | |
| bmj_dma | full | ? | not run | | | | | | | |
| bmj_rx_tcp | full | ? | not run | | | | | | | |
| bmj_timer | full | ? | not run | | | | | | | |
| bmj_tx_sched | full | ? | not run | | | | | | | |
| bmj_conn | full | ? | not run | | | | | | | |
| bmj_rx_place | full | ? | not run | | | | | | | |
| bmj_lookup | full | ? | not run | | | | | | | |
| bmj_host | full | ? | not run | | | | | | | |
| bmj_ctx | full | ? | not run | | | | | | | |
| bmj_tx_build | full | ? | not run | | | | | | | |

## bmj_stats, full

Macros: none.

| Slack (ps) | Cells (buffers) | Largest fanout | Startpoint | Endpoint |
|---|---|---|---|---|
| 676.0 | 16 (9) | 62 | i_rd_idx[0] | rd_low_r[0]$_SDFF_PN0_ |
| 679.7 | 16 (9) | 62 | i_rd_idx[0] | rd_low_r[3]$_SDFF_PN0_ |
| 680.2 | 16 (9) | 60 | i_rd_idx[0] | rd_low_r[19]$_SDFF_PN0_ |
| 705.6 | 16 (10) | 60 | i_rd_idx[0] | rd_low_r[15]$_SDFF_PN0_ |
| 706.2 | 17 (10) | 60 | i_rd_idx[0] | rd_high_r[31]$_SDFF_PN0_ |

## bmj_rx_parse, full

Macros: 64 fakeregfile_128x64.

| Slack (ps) | Cells (buffers) | Largest fanout | Startpoint | Endpoint |
|---|---|---|---|---|
| 213.3 | 25 (3) | 38 | u_hdr.o_tcp_hdr[103]$_DFF_P_ | u_opts.carry_c4[33]$_DFF_P_ |
| 213.3 | 25 (3) | 38 | u_hdr.o_tcp_hdr[103]$_DFF_P_ | u_opts.carry_c4[34]$_DFF_P_ |
| 213.8 | 25 (3) | 38 | u_hdr.o_tcp_hdr[103]$_DFF_P_ | u_opts.carry_c4[35]$_DFF_P_ |
| 216.4 | 25 (3) | 38 | u_hdr.o_tcp_hdr[103]$_DFF_P_ | u_opts.carry_c4[38]$_DFF_P_ |
| 216.6 | 25 (3) | 38 | u_hdr.o_tcp_hdr[103]$_DFF_P_ | u_opts.carry_c4[25]$_DFF_P_ |

## bmj_exc, full

Macros: 4 fakeregfile_128x64.

| Slack (ps) | Cells (buffers) | Largest fanout | Startpoint | Endpoint |
|---|---|---|---|---|
| 638.4 | 18 (15) | 35 | _50215_ | o_raw_data[115] |
| 639.4 | 18 (15) | 35 | _50215_ | o_raw_data[116] |
| 641.4 | 18 (15) | 35 | _50215_ | o_raw_data[114] |
| 642.5 | 18 (15) | 35 | _50215_ | o_raw_data[121] |
| 642.9 | 18 (15) | 35 | _50215_ | o_raw_data[125] |
