# Bemidji-TOE

Bemidji-TOE is a full-offload TCP/IP engine for 100GbE storage adapters, written
in SystemVerilog. The host keeps its sockets and drives the block through
submission and completion rings in host memory, and the block runs TCP beneath
them for up to 8,192 hardware-resident IPv4 and IPv6 connections, moving payload
between the wire and host buffers by DMA with no copy.

```
 MAC rx --> rx_parse --key--> lookup --RX event FIFO--+
              |  frame buffer                         v
              |            timer --expiry------> ctx pipeline <-- conn <-- host <-- SQ/CQ rings
              |                                   | X: rx_tcp, cc   (receive compute)
              |                                   | X: tx_compute   (transmit compute)
              v            placement <------------+-- pure ACK lane -------------+
           rx_place --writes--> dma <-------------+-- control, eligibility --> tx_sched
              ^                  | reads          |                        | grants
              +--- payload ------+                +------- TX event <--- tx_build --> MAC tx
  exc: exception frames to the host raw queue, raw frames from the host to the transmit mux
```

The specification of everything seen at the ports and registers is
[doc/interface.rst](doc/interface.rst). The microarchitecture is in
[doc/architecture.rst](doc/architecture.rst), and the design review with the
test that covers each finding is in [doc/design_review.rst](doc/design_review.rst).
Host software includes [include/bmj_regs.h](include/bmj_regs.h).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, one folder per area, with `bmj_large.f` and `bmj_small.f` file lists |
| `dv/` | unit testbenches (`dv/unit/`), the top-level testbench and tests (`dv/tb/`, `dv/top/`), test inputs (`dv/cases/`), the test runner |
| `model/` | rumur models of the context pipeline and of connection states |
| `doc/` | specification, architecture, design review |
| `syn/` | elaboration check |
| `include/` | C register header |

## Builds

| parameter | large (default) | small |
|---|---|---|
| `DATA_W` | 256 | 64 |
| `N_CONN` | 8,192 | 1,024 |
| `N_QP` | 64 | 16 |
| `N_RTAG` | 64 | 16 |

The small build is selected by top-level parameters alone (`rtl/bmj_small.f`).

## Running

`.ci/run` installs what it needs and runs `make ci`, which is the test command:

```
make ci        # lint, elab and test
make lint      # Verilator -Wall and slang on both builds
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # every unit and top-level test on fixed seeds
make model     # rumur models (outside CI)
```

## Status

This section is rewritten as units land.
