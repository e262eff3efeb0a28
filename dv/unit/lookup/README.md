# bmj_lookup testbench

The testbench drives bmj_lookup with lookups at the full rate of one key every two cycles while it issues inserts, deletes and listen commands, and checks every result against a reference model. The model is a SystemVerilog associative array from tuple to connection and incarnation, plus the listen table. Each command's response is checked against the model and then applied to it in the cycle of o_resp_valid. For LISTEN the model expects the lowest free entry, ADDR_IN_USE for a key that is already listening and LISTEN_FULL for a full table, and for UNLISTEN the entry with exactly that key or NOT_LISTENING. A lookup with no connection expects the lowest exact listener of its family, address and port, else the lowest wildcard listener (address zero) of its family and port.

A lookup issued in cycle v is expected to see every command whose response came in cycle v + 2 or earlier, and none that came later. The one exception is a key whose insert is still running when the lookup passes stage 2. A kick may already have placed that key in a way, so a hit with the new owner is accepted as well as a miss. Every other key must be found exactly, including keys that the engine is moving through the stash.

Colliding keys are found by linear algebra rather than by search. Way w hashes with the CRC-32C of the key rotated left by w quarters of its 289 bits (0, 72, 144 and 216 bits), which is affine in the key bits, so the testbench builds the matrix of index changes of all four ways for 64 chosen key bits and takes its kernel by elimination. Any combination of kernel vectors added to a base key leaves all four way indices unchanged. The testbench has its own model of the rotation and the CRC-32C and compares it with the DUT's stage 2 indices on every lookup, so a mismatch in hashing, rotations or seeds fails the test.

## Tests

| test | build | what it runs |
|---|---|---|
| lookup_random | N_CONN = 1024 | fill to N_CONN keys, random churn, a colliding set that fills the CAM, then inserts until 64 fail, delete all |
| lookup_collide | N_CONN = 1024 | 44 colliding IPv6 keys and then 44 IPv4 keys into an empty table, where exactly 36 must fit (4 ways and 32 CAM entries), deletes and refills, then mixed traffic |
| lookup_reset | N_CONN = 1024 | reset during a kick chain (once also again during the sweep), with a lookup and an insert in the first cycle of o_init_done |
| lookup_large | N_CONN = 8192 | the colliding set, fill to N_CONN, churn, overfill until 32 inserts fail, delete all |
| lookup_capacity | N_CONN = 1024 | N_CONN IPv4 keys with random addresses and ports into an empty table, where every insert must succeed and at most 4 keys may end in the CAM, then churn and delete all |
| lookup_capacity_large | N_CONN = 8192 | the same at N_CONN = 8192 |

After every failed insert phase the testbench looks up every present key and a sample of the refused ones. Run the tests from the repository root with `BUILD_DIR=build/lookup dv/run_tests.sh lookup_`.

## Limits

For random keys the model cannot tell which slots are taken, so an insert failure is accepted when each of the key's four slots could be held by a present key and at least 36 keys are present. The exact count is checked only in the colliding-key phases of lookup_collide and lookup_large, where the table holds nothing else. The testbench reads a few internal signals (stage 2 indices, stash, kick and CAM write strobes, sweep index) for the hash cross-check, coverage counts and stimulus timing, so renaming them needs a matching change in tb_bmj_lookup.sv.
