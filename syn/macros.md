# RAM macros for the ASAP7 flow

The RAM wrappers keep arrays of 4,096 bits or less as flip-flops. When `LPW_ASAP7_MACROS` is defined, a larger array is tiled onto the ASAP7 platform's macros: `lpw_ram_1p` uses the single-port `fakeram7` macros and `lpw_ram_1r1w` uses the one-read, one-write `fakeregfile` macros. The upper address bits pick a row of tiles, every tile of a row shares the address, and a registered row select steers the read data. The last row and column can be partly used, and unused write data bits are tied to zero.

For every array the wrapper picks the macro shape whose tiling places the least footprint. The footprint of one macro is its LEF size plus the 2 um halo on each side (`MACRO_PLACE_HALO = 2 2`). Where two shapes tie, the one with fewer tiles is taken. The choice is made at elaboration time from the tables in the wrappers, so every table is mapped by the same rule.

| macro | ports | size (um) | footprint (um^2) |
|---|---|---|---|
| fakeram7_64x21 | 1 | 5.51 x 11.2 | 145 |
| fakeram7_64x25 | 1 | 13.11 x 6.0 | 171 |
| fakeram7_64x28 | 1 | 14.63 x 6.0 | 186 |
| fakeram7_64x256 | 1 | 33.25 x 46.8 | 1,892 |
| fakeram7_128x64 | 1 | 16.72 x 21.6 | 530 |
| fakeram7_256x32 | 1 | 8.36 x 42.0 | 569 |
| fakeram7_256x34 | 1 | 8.93 x 42.0 | 595 |
| fakeram7_256x256 | 1 | 33.25 x 84.0 | 3,278 |
| fakeram7_2048x39 | 1 | 20.33 x 166.6 | 4,151 |
| fakeregfile_32x46 | 1R1W | 6.08 x 16.8 | 210 |
| fakeregfile_64x64 | 1R1W | 8.36 x 28.0 | 396 |
| fakeregfile_128x64 | 1R1W | 8.36 x 33.6 | 465 |

Shapes seen in the wrapper tests and lint builds map as follows (counted with Yosys `stat`):

| wrapper | depth x width | macro | tiles |
|---|---|---|---|
| lpw_ram_1p | 40 x 200 | fakeram7_64x25 | 1 x 8 |
| lpw_ram_1p | 300 x 70 | fakeram7_64x25 | 5 x 3 |
| lpw_ram_1p | 8,192 x 64 | fakeram7_2048x39 | 4 x 2 |
| lpw_ram_1p | 32,768 x 200 | fakeram7_2048x39 | 16 x 6 |
| lpw_ram_1r1w | 300 x 70 | fakeregfile_128x64 | 3 x 2 |
| lpw_ram_1r1w | 4,096 x 64 | fakeregfile_128x64 | 32 x 1 |
| lpw_ram_1r1w | 32,768 x 200 | fakeregfile_128x64 | 256 x 4 |

The platform ships the macros without simulation models, so `asap7_macros.v` holds our own. Yosys reads it with `read_verilog -lib`, which keeps only the ports, and the macro-mode wrapper tests simulate with it. The libraries do not say what a read of the word being written returns. The models return the old word, which is what `lpw_ram_1r1w` promises. A `fakeram7` model also drives its output on a write, so `lpw_ram_1p` holds the last read word in its own register.

To see the mapping of any build, elaborate it with the macros and count the cells:

```
yosys -p "read_verilog -lib syn/asap7_macros.v; read_slang -f rtl/lpw.f -DLPW_ASAP7_MACROS --top lpw_top; hierarchy -top lpw_top; flatten; stat"
```

## Pipelined wrappers

Tables built to the memory timing rule (architecture, Order timing) set `Pipelined` on either wrapper. The array is then split into macro groups, and each group has its own copy of the enable, address and write data registers, which drive only the tiles of that group. A group's read data is registered beside the group after the select among its own rows. A table of several groups selects among the groups in one more registered stage.

| parameter | default | meaning |
|---|---|---|
| `Pipelined` | 0 | 1: group registers on the way in and out of the array, read data after `lpw_pkg::ram_read_latency(MacroGroups)` cycles |
| `MacroGroups` | 1 | macro groups of a pipelined array, fixed by the instance and never derived from `Depth` |

| port | direction | meaning |
|---|---|---|
| `rvalid_o` | out | the read (`re_i`, or `req_i && !we_i` on `lpw_ram_1p`) delayed by the read latency |

A read or write issued in cycle t runs as follows:

| cycle | step |
|---|---|
| t | the caller drives enable, address and write data from its own logic |
| t+1 | the group registers drive the macros of their group, and the macros are accessed |
| t+2 | the group's read data is registered beside the group |
| t+3 | `rdata_o` and `rvalid_o` are valid with one group, or the select across groups is registered |
| t+4 | `rdata_o` and `rvalid_o` are valid with several groups |

A read issued in cycle t returns the word as left by every write issued before t, and by no write issued in t or later. The caller forwards those writes itself. `rdata_o` is defined only while `rvalid_o` is asserted. On `lpw_ram_1p` a cycle holds one access, so a read and a write never share a cycle.

We split the rows of tiles evenly over the groups, the first `Rows % MacroGroups` groups taking one row more, and `MacroGroups` must not exceed the rows. The rule allows about 64 tiles a group, so a 32,768 x 200 table (256 rows of four `fakeregfile_128x64`) needs 16 groups. The flop model keeps one register set for all groups but the same stages, so its latency and collision behaviour are exactly those of the macro build at every depth.

Reset clears the enables in flight and `rvalid_o`. A write that is still in the group registers when reset is asserted is dropped, and a read in flight returns no `rvalid_o`.

With `Pipelined = 0` the wrappers work as before, `ReadStage` and `ReadGroups` included, and `rvalid_o` follows the read by one cycle, or two with `ReadStage`. A pipelined `lpw_ram_1r1w` takes `ReadGroups = 1` and `ReadStage = 0`. Every caller connects `rvalid_o`, since lint allows no open output. A caller that counts the latency itself asserts `rvalid_o` in the cycle it takes the data.

Each wrapper asserts at most one read and one write per cycle (one access on `lpw_ram_1p`) at the rows of tiles and at the group read data, `rvalid_o` exactly the read latency after each read, known enables and addresses, and addresses in range. The prim tests (`dv/prims/tests.mk`) run random reads and writes against a reference array in the testbench, with the latency and `rvalid_o` checked on every read, for one group and several groups, in the flop model and with the macro models.

We synthesized one pipelined shape at full size, the record array of 32,768 x 323 bits in 24 groups (`make synth SYN_DESIGN=lpw_ram_1r1w SYN_PARAMS="Depth 32768 Width 323 Pipelined 1 MacroGroups 24"`, two cores, under nine minutes). It maps to 1,536 `fakeregfile_128x64` macros in 256 rows of six, so 16 groups hold 11 rows (66 tiles) and eight hold 10 rows (60 tiles), and to 183,601 cells. The paths below are from the synthesized netlist at the slow corner, without placement, wires or buffering, so they show the logic of each stage and not its placed delay.

| path | arrival (ps) | slack (ps) | logic |
|---|---|---|---|
| group address register to macro address pin | 632.8 | 983.2 | none, one unbuffered net to 66 macros |
| macro read data to group read data register | 385.3 | 1,260.8 | 218 ps macro access, five gates of row select |
| group read data register to select register | 284.5 | 1,372.9 | four gates of group select |

The copies of the group registers have the same inputs, so synthesis would merge them back into one register set that drives every macro. They carry the `keep` attribute to prevent that, and a first run without it showed that merge, with one address register driving all 1,536 macros. The worst hold slack inside the array is 24.9 ps at the fast corner. Placement and routing of this shape were not run.
