# Herberton-BDT

Herberton-BDT is a solar flare trigger for a space EUV imager, delivered as
Verilog-2005 RTL with a SystemVerilog testbench under Verilator. It takes
four 16-bit pixels per clock on AXI4-Stream, sums exact raster moments over up
to 64 tiles of a frame up to 4096 x 4096, derives 32 fixed-point features per
tile, scores them with a boosted ensemble of up to 256 depth-6 trees on 16
lanes and raises `trigger_o` exactly L cycles after the frame's last beat.
Records go to a ring in memory over AXI4, models load over AXI4 with CRC-32
into two SECDED-protected banks, and APB4 registers control it. The target is
one 360 MHz clock on ASAP7.

```
 s_axis ─► ingress ─► moments ─► features ─► scorer ─► ensemble ─► recorder ─► m_axi (write)
              │          │       (history)    ▲  ▲        │
              │          │                    │  │        └─► trigger ─► trigger_o
              └─ start of frame ─► regs ◄─────┘  └─ injector ◄─┐
                                   model_store ─► lane memories│
                                        ▲                       │
                                        └──── axi_rd ◄──────────┴─ m_axi (read)
 apb ─► regs ─► irq_o
```

## Layout

| path | contents |
|---|---|
| `rtl/` | RTL, one module per file, `rtl/include/` localparam include files, `rtl/*.f` file lists |
| `sw/hbd_regs.h` | C register header |
| `dv/` | testbenches, bound checkers (`dv/bind/`), reference model (`dv/model/`), stimulus (`dv/py/`), test inputs (`dv/tests/`) |
| `doc/` | specification (`interface.rst`), microarchitecture, design review |
| `syn/` | ASAP7 flow configuration and constraints |

## Builds

| build | file list | PIXEL_W | TILE_MAX | LANES | TREES | DEPTH | L |
|---|---|---|---|---|---|---|---|
| default | `rtl/build_default.f` | 16 | 512 | 16 | 256 | 6 | 389 |
| small | `rtl/build_small.f` | 12 | 64 | 4 | 64 | 4 | 383 |
| large | `rtl/build_large.f` | 16 | 1024 | 4 | 512 | 8 | 1291 |

## Build and test

The test command is `make ci`, which runs `lint` (Verilator `-Wall` and slang
on every build), `elab` (Yosys reads the design and checks for latches,
loops, undriven and multiply driven nets) and `test` (unit and top-level
tests). `.ci/run` installs the Python packages in `dv/requirements.txt` and
calls it.

## Measured results

No figure has been measured yet.

## Known issues

- The design is being built unit by unit. Units that have not landed make
  `lint`, `elab` and the top-level tests fail.
