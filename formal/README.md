# Formal checks

We prove a handful of properties that random simulation hits only by luck:
ordering, exclusive ownership of a connection, nothing lost or duplicated, and
bounded waiting. Each unit gets a harness module under `formal/` that
instantiates it at a small size, holds the environment assumptions, and states
every property twice. The `f_` form is a clocked `assert property` of one
expression, which is what Yosys reads through `read_slang`. The `a_` form is the
same property as concurrent SVA with implications, for Verilator only, and sits
under `ifndef SYNTHESIS`. Simulation runs both.

`make formal` runs every `formal/*.sby` and the fault runs of
`formal/faults.tsv`, two sby runs at a time (`FORMAL_JOBS`), and `make ci` runs
it beside the tests. It fails on any failed, undecided or timed-out task. A
regex (`make formal FILTER=ctx`) restricts the run to matching names. The sby
work folders go under the build folder (`build/formal`).
The random simulations of the harnesses are part of `make test` through
`dv/unit/formal/tests.txt`.

## Proofs

| Unit | Size | Engine | Result |
|---|---|---|---|
| `bmj_fifo` | DEPTH 4, WIDTH 4 | abc pdr | unbounded |
| `bmj_rr_arb` | N 4 | abc pdr | unbounded |
| `bmj_ctx` | N_CONN 4, 4 data bits per bank | smtbmc bitwuzla | bounded, depth 30 |
| `bmj_timer_release` | N_REC 4 | smtbmc bitwuzla | bounded, depth 12 |
| `bmj_lookup_cam` | DEPTH 4, 3 key bits | abc pdr | unbounded |
| `bmj_conn_free` | N_CONN 4 | abc pdr | unbounded |
| `bmj_dma_rd` read tags | N_RTAG 2, N_RDQ 2, DATA_W 256 | smtbmc bitwuzla | bounded, depth 18 |

The depth of a bounded proof is the number of cycles from reset, reset cycle
included.

## Properties

| Property | Meaning |
|---|---|
| `bmj_fifo_formal.f_order` | a word comes out exactly once and in push order |
| `bmj_fifo_formal.f_count` | `o_count` equals pushes minus pops |
| `bmj_fifo_formal.f_count_bound` | `o_count` never exceeds DEPTH |
| `bmj_fifo_formal.f_full`, `f_empty` | ready and valid follow the count, so a full FIFO takes no push |
| `bmj_rr_arb_formal.f_onehot` | at most one grant |
| `bmj_rr_arb_formal.f_grant_is_req` | a grant goes to a requester |
| `bmj_rr_arb_formal.f_valid`, `f_idx` | `o_valid` and `o_grant_idx` match the grant |
| `bmj_rr_arb_formal.f_wait` | an input that keeps requesting is granted before N-1 other grants have passed it |
| `bmj_ctx_formal.f_spacing` | two events of one connection are at least three cycles apart from X1 to W |
| `bmj_ctx_formal.f_newest_*` | in X1 every bank shows the last value committed for the connection |
| `bmj_ctx_formal.f_write_*` | a bank RAM is written exactly when W holds an event with a connection, the compute asks for the write and the event is not squashed, and only at that connection |
| `bmj_timer_release_formal.f_pop_added` | an entry is popped only after an add, and once per add |
| `bmj_timer_release_formal.f_add_free` | an add never lands on an entry still waiting |
| `bmj_timer_release_formal.f_not_early` | an entry is popped only once the release time has passed the end of its bin |
| `bmj_timer_release_formal.f_info` | the expiry carries the generation, incarnation and deadline of its add |
| `bmj_timer_release_formal.f_fire_owed` | every expiry at the output matches an add of its record that has not fired yet |
| `bmj_lookup_cam_formal.f_lookup`, `f_engine` | a held key is found with its owner (and index), and a key not held misses |
| `bmj_lookup_cam_formal.f_one_match` | at most one entry matches a key |
| `bmj_lookup_cam_formal.f_free` | `o_full` and `o_free_index` point at a free entry |
| `bmj_ctx_formal.f_rx_wait` | a receive event at the head of its queue is taken within two cycles of waiting |
| `bmj_ctx_formal.f_tx_wait`, `f_host_wait` | a transmit or host event that keeps requesting waits at most one grant of the other port |
| `bmj_ctx_formal.f_rr_busy` | the round robin slot is never left idle while the transmit or host port requests it |
| `bmj_conn_free_formal.f_unique` | the head of the free list is never an ID that is handed out |
| `bmj_conn_free_formal.f_conserve` | after the sweep, IDs in the list plus IDs handed out equal N_CONN |
| `bmj_conn_free_formal.f_in_range` | the head is always below N_CONN |
| `bmj_dma_tag_formal.f_unique` | a read tag taken from the free list is never one still out |
| `bmj_dma_tag_formal.f_conserve` | once the list is filled, free tags plus tags out equal N_RTAG |
| `bmj_dma_tag_formal.f_id_idle` | an ARID is never issued while read beats of that ID are still owed |
| `bmj_dma_tag_formal.f_id_range` | an ARID is always below N_RTAG |

## Harness notes

The FIFO harness writes its push number into every word instead of free data.
The FIFO never looks at its data, so a lost, repeated or reordered word still
shows up as a tag mismatch.

The context harness stands in for both computes. It writes back the value read
in X1 plus one, two cycles later in W, with free write enables, and keeps a
shadow of every bank that it updates only for writes that should commit. Only
the low four bits of each bank are counted and compared, and the rest is
written as zero, so the solver can drop the unused RAM bits. The forwarding
muxes select whole banks, so a wrong source still shows in those bits. The
receive FIFO keeps its depth of N_RX_SLOT because the depth is a package
constant. Connection numbers are assumed below N_CONN.

The timer harness drives the entry sweep after reset itself, as the wheel does,
announces each add a cycle ahead on `i_next_rec`, queries the same record, and
adds only while `o_query_full` is low. Time is assumed to run forward and
is driven through a 20-bit input (about 1 ms), and added ticks stay below 64,
which the release tick cannot pass within the proof depth. The harness gives
the release position back as the microsecond count, so the move of an empty
release stage to the count after a time step is outside the proof. Note that `bmj_timer_release` does not elaborate
below N_REC = 4.

The free list harness pops only a valid head after the sweep, and returns only
IDs that it holds, as `bmj_conn` does. Together, `f_unique` and `f_conserve`
mean that nothing is lost or duplicated, because a duplicate in the list would
leave an ID missing and be handed out twice once both copies reach the head.

The port waits of the context pipeline hold under any input. Receive events
have the highest priority, so the congestion results, the timer and the round
robin of the transmit and host ports wait behind a stream of receive events
without a bound, which is intended.

The CAM harness assumes what the lookup engine guarantees: a write goes to a
free entry with a key the table does not hold, a clear goes to a held entry, and
the two never come together. Keys are three bits wide, which gives more distinct
keys than the table and its ports can hold at once.

The command ordering of the timer (`bmj_timer.f_last_command_wins`, a watched
record's filing leaves it armed with its newest arm, or not armed after a
cancel) is stated in the RTL in both forms but only simulated, by `timer_unit`.
It has no proof. After reset the wheel sweeps 8,192 head words before it takes
a command, and the head RAM keeps that size at any `N_CONN`, so a bounded proof
would need a depth above 8,192. A proof needs the wheel geometry made a
parameter first.

The read tag harness instantiates the whole of `bmj_dma_rd` and plays the
memory, which returns the beats it owes for any ID in any order with an OKAY
response. Clients ask for 1 to 48 bytes in the last 64 bytes of the first
4 KB page, so bursts split at the page boundary, and hold a request until it is
taken. A tag counts as out from its pop until the registered clear puts it
back. A second issue of a tag is first reachable at step 11, so the depth of
18 leaves seven cycles of reuse. An abc pdr run at N_RTAG 4 had not converged
after about 2.5 minutes and was stopped, and bitwuzla at N_RTAG 4 needed about
3 minutes for step 18 alone. The receive frame slots have a free mask in
`bmj_rx_parse` beside the header parse that decides drops, and it has no
proof.

## Fault runs

Every `f_` assertion has at least one row in `faults.tsv`. A row names a text
to replace in an RTL file and the assertion that must fail. The runner puts the
change into a copy under the build folder, removes every other assertion, and
requires the named one to fail. Each task with covers also shows that the
interesting cases are reachable, for example forwarding from W, WB1 and WB2 in
the context pipeline.
