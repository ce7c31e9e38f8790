#!/usr/bin/env python3
# =============================================================================
# macro_placement.py : writes the macro placement file of each unit
# =============================================================================
"""Write syn/mub_UNIT_macros.tcl for every unit with register-file macros."""

import argparse
import re
import sys
from pathlib import Path

SYN_DIR = Path(__file__).resolve().parent

# -----------------------------------------------------------------------------
# ASAP7 platform geometry (nm)
# -----------------------------------------------------------------------------
# fakeregfile_128x64: every signal pin is a 24 nm square on M4 at the left
# edge (R0), centred 60 + 144 k nm above the bottom edge.
MACRO_W = 8360
MACRO_H = 33600
PIN_W = 24
PIN_Y0 = 60

# Routing tracks: M4 horizontal and M5 vertical, both 48 nm apart from 12 nm
TRACK_PITCH = 48
TRACK_OFFSET = 12

# Power grid M5 stripes: VSS and VDD pairs, 120 nm wide, every 5.4 um from
# 300 nm (VSS centre) and 492 nm (VDD centre) right of the core edge
STRIPE_PITCH = 5400
STRIPE_SPAN = (300 - 60, 492 + 60)

# Room kept between a pin edge and the nearest stripe, and the halo that
# keeps cells off the pin edge
STRIPE_CLEARANCE = 600
PIN_HALO = 2000

# Units whose macros share their tie cells, TIE_FANOUT pins to a cell
SHARED_TIES = set()
TIE_FANOUT = 16

# Units with an M5 keep-out over the pin strip of each macro, from
# KEEPOUT_NEAR to KEEPOUT_FAR inside the pin edge. It closes the M5 tracks
# over the macro next to its pins, where a V4 would short the macro's M4
# strap, and keeps 40 nm from a wire on the track outside.
PIN_EDGE_KEEPOUT = {"mub_acq", "mub_rake"}
KEEPOUT_NEAR = 40
KEEPOUT_FAR = 200

# Gap between the backs of a pair, the least that keeps both pin edges off
# the M5 tracks
PAIR_GAP = 56

# Least gap between macros in a column and at its ends, room for the rows
# and wires that cross the column
MIN_GAP = 6000

# -----------------------------------------------------------------------------
# Columns of each unit, from left to right
# -----------------------------------------------------------------------------
# A west column has its backs at the left core edge and its pins to the
# right (MY), an east column the mirror (R0). A pair column holds macros
# back to back, the left one with its pins to the left (R0), the right one
# with its pins to the right (MY). Macros in a column are listed from the
# bottom up.


def tile(array, row, col):
    return f"{array}.g_macro.g_row[{row}].g_col[{col}].u_tile"


def rows(array, count, col=0):
    return [tile(array, row, col) for row in range(count)]


def cols(array, count, row=0):
    return [tile(array, row, col) for col in range(count)]


def cir_bank(bank):
    return rows(f"g_bank[{bank}].u_bank.u_main", 2) + rows(f"g_bank[{bank}].u_bank.u_group", 2)


def acq_golay(stage, count):
    return [tile(f"u_golay.g_stage[{stage}].u_delay.g_ram.u_ram", row, col)
            for row in range(count // 2) for col in range(2)]


def acq_metric(col):
    return rows("u_metric.u_b_delay.g_ram.u_ram", 4, col)


UNITS = {
    "mub_rx": [
        ("west", rows("u_buf.u_ram", 2)),
        ("pair", list(zip(rows("u_buf.u_ram", 4)[2:], cols("u_ccdm.u_buf", 4)[2:]))),
        ("east", cols("u_ccdm.u_buf", 2)),
    ],
    "mub_tx": [
        ("west", rows("u_fifo.u_ram", 2)),
        ("pair", list(zip(rows("u_fifo.u_ram", 4)[2:], rows("u_fifo.u_len_ram", 4)[2:]))),
        ("east", rows("u_fifo.u_len_ram", 2)),
    ],
    "mub_cir": [
        ("west", cir_bank(0)),
        ("pair", list(zip(cir_bank(1), cir_bank(2)))),
        ("pair", list(zip(cols("u_delay.u_ram", 4, 0), cols("u_delay.u_ram", 4, 1)))),
        ("east", cir_bank(3)),
    ],
    "mub_acq": [
        ("west", acq_metric(0)),
        ("pair", list(zip(acq_metric(1), acq_golay(8, 4)))),
        ("pair", list(zip(acq_golay(7, 2), acq_golay(5, 2)))),
        ("east", acq_metric(2)),
    ],
    "mub_rake": [
        ("west", rows("u_store.u_ram", 6)[:3]),
        ("east", rows("u_store.u_ram", 6)[3:]),
    ],
}


# -----------------------------------------------------------------------------
# Alignment
# -----------------------------------------------------------------------------
def pin_edge(x, orient):
    return x if orient == "R0" else x + MACRO_W


def pin_centre_x(x, orient):
    return x + PIN_W // 2 if orient == "R0" else x + MACRO_W - PIN_W // 2


def aligned(x, orient, core_x0):
    """Pin centres midway between M5 tracks and the pin edge clear of stripes."""
    if (pin_centre_x(x, orient) - TRACK_OFFSET) % TRACK_PITCH != TRACK_PITCH // 2:
        return False
    edge = pin_edge(x, orient)
    phase = (edge - core_x0) % STRIPE_PITCH
    low, high = STRIPE_SPAN
    gap = min(abs(phase - low), abs(phase - high),
              abs(phase - STRIPE_PITCH - high), abs(phase + STRIPE_PITCH - low))
    return not (low <= phase <= high) and gap >= STRIPE_CLEARANCE


def snap_x(x, orient, core_x0, step):
    """The nearest aligned x from x onwards in the direction of step (+1 or -1)."""
    while not aligned(x, orient, core_x0):
        x += step
    return x


def snap_y(y):
    """Bottom edge such that every pin centre lies on an M4 track (R0 and MY)."""
    return y - (y + PIN_Y0 - TRACK_OFFSET) % TRACK_PITCH


# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
def column_ys(count, core_y0, core_y1):
    """Macros spread evenly over the core height, with equal gaps at the ends."""
    gap = (core_y1 - core_y0 - count * MACRO_H) // (count + 1)
    if gap < MIN_GAP:
        raise ValueError(f"{count} macros do not fit a column of {core_y1 - core_y0} nm")
    return [snap_y(core_y0 + gap + index * (MACRO_H + gap)) for index in range(count)]


def place_unit(columns, core):
    core_x0, core_y0, core_x1, core_y1 = core
    widths = [2 * MACRO_W + PAIR_GAP if kind == "pair" else MACRO_W for kind, _ in columns]
    channel = (core_x1 - core_x0 - sum(widths)) // (len(columns) - 1)
    placements = []
    left = core_x0
    for (kind, macros), width in zip(columns, widths):
        count = len(macros)
        ys = column_ys(count, core_y0, core_y1)
        if kind == "west":
            x = snap_x(core_x0, "MY", core_x0, +1)
            placements += [(name, x, y, "MY") for name, y in zip(macros, ys)]
        elif kind == "east":
            x = snap_x(core_x1 - MACRO_W, "R0", core_x0, -1)
            placements += [(name, x, y, "R0") for name, y in zip(macros, ys)]
        else:
            x = snap_x(left, "R0", core_x0, +1)
            right_x = snap_x(x + MACRO_W + PAIR_GAP, "MY", core_x0, +1)
            for (west, east), y in zip(macros, ys):
                placements.append((west, x, y, "R0"))
                placements.append((east, right_x, y, "MY"))
        left += width + channel
    return placements


def halo(orient):
    """Left, below, right and above: the halo lies on the pin side only."""
    return (PIN_HALO, 0, 0, 0) if orient == "R0" else (0, 0, PIN_HALO, 0)


# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------
def um(value):
    return f"{value / 1000:.3f}"


def tcl_name(name):
    return "{" + name + "}"


def write_unit(unit, placements, core):
    path = SYN_DIR / f"{unit}_macros.tcl"
    rule = "# " + "=" * 78
    lines = [
        rule,
        f"# {path.name} : register-file macro placement of {unit}",
        rule,
        "",
        "# Generated by syn/macro_placement.py from its column table and the core",
        "# of syn/config.mk. Edit the generator and run it again, not this file.",
        "",
        "# Instance, lower-left corner (um), orientation, halo left, below, right",
        "# and above (um)",
        "set unit_macros {",
    ]
    width = max(len(tcl_name(name)) for name, *_ in placements)
    for name, x, y, orient in placements:
        halo_text = " ".join(um(side) for side in halo(orient))
        lines.append(f"  {tcl_name(name):<{width}}  {um(x):>8} {um(y):>8}  {orient:<2}  {{{halo_text}}}")
    lines += [
        "}",
        "",
        "# Placement and halos",
        "set block [ord::get_db_block]",
        "foreach {name x y orient halo} $unit_macros {",
        "  if {[$block findInst $name] eq \"NULL\"} {",
        "    puts \"Macro $name of the placement file is not in the netlist.\"",
        "    continue",
        "  }",
        "  place_macro -macro_name $name -location [list $x $y] -orientation $orient -exact",
        "  set box [[$block findInst $name] getBBox]",
        "  lassign $halo left below right above",
        "  set x0 [expr {[ord::dbu_to_microns [$box xMin]] - $left}]",
        "  set y0 [expr {[ord::dbu_to_microns [$box yMin]] - $below}]",
        "  set x1 [expr {[ord::dbu_to_microns [$box xMax]] + $right}]",
        "  set y1 [expr {[ord::dbu_to_microns [$box yMax]] + $above}]",
        "  create_blockage -region [list $x0 $y0 $x1 $y1] -inst $name",
        "}",
        "",
        "# Every macro of the netlist must be listed, so that none is left to the placer",
        "set listed [lmap {name x y orient halo} $unit_macros {set name}]",
        "foreach inst [$block getInsts] {",
        "  set name [string map {\\\\ {}} [$inst getName]]",
        "  if {[[$inst getMaster] getType] eq \"BLOCK\" && [lsearch -exact $listed $name] < 0} {",
        "    error \"macro $name has no place in the placement file\"",
        "  }",
        "}",
        "",
    ]
    if unit in PIN_EDGE_KEEPOUT:
        lines += KEEPOUT_BLOCK
    if unit in SHARED_TIES:
        lines += TIE_BLOCK
    path.write_text("\n".join(lines))
    return path


KEEPOUT_BLOCK = f"""# M5 keep-out over the pin strips
set m5 [[ord::get_db_tech] findLayer M5]
foreach {{name x y orient halo}} $unit_macros {{
  set box [[$block findInst $name] getBBox]
  if {{$orient eq "R0"}} {{
    set x0 [expr {{[$box xMin] + [ord::microns_to_dbu {um(KEEPOUT_NEAR)}]}}]
    set x1 [expr {{[$box xMin] + [ord::microns_to_dbu {um(KEEPOUT_FAR)}]}}]
  }} else {{
    set x0 [expr {{[$box xMax] - [ord::microns_to_dbu {um(KEEPOUT_FAR)}]}}]
    set x1 [expr {{[$box xMax] - [ord::microns_to_dbu {um(KEEPOUT_NEAR)}]}}]
  }}
  odb::dbObstruction_create $block $m5 $x0 [$box yMin] $x1 [$box yMax]
}}
""".splitlines() + [""]


# The floorplan gives every tied macro pin a tie cell of its own, 64 write
# mask pins and the unused data pins of each macro. These go back to one
# cell for TIE_FANOUT neighbouring pins, and the spare cells are removed.
TIE_BLOCK = f"""# Shared tie cells
foreach {{name x y orient halo}} $unit_macros {{
  set shared [dict create]
  foreach iterm [[$block findInst $name] getITerms] {{
    set net [$iterm getNet]
    if {{$net eq "NULL" || [llength [$net getITerms]] != 2}} {{
      continue
    }}
    foreach other [$net getITerms] {{
      set tie [$other getInst]
      if {{$tie ne [$iterm getInst] && [string match TIE* [[$tie getMaster] getName]]}} {{
        dict lappend shared [[$tie getMaster] getName] $iterm
      }}
    }}
  }}
  dict for {{master iterms}} $shared {{
    set index 0
    foreach iterm $iterms {{
      set net [$iterm getNet]
      if {{$index % {TIE_FANOUT} == 0}} {{
        set kept $net
      }} else {{
        foreach other [$net getITerms] {{
          if {{[$other getInst] ne [$iterm getInst]}} {{
            set tie [$other getInst]
          }}
        }}
        $iterm disconnect
        odb::dbInst_destroy $tie
        odb::dbNet_destroy $net
        $iterm connect $kept
      }}
      incr index
    }}
  }}
}}
""".splitlines() + [""]


def read_cores(config):
    cores = {}
    for match in re.finditer(r"^CORE_(mub_\w+)[ \t]*=[ \t]*([\d. \t]+)$", config.read_text(), re.M):
        values = [round(float(value) * 1000) for value in match.group(2).split()]
        cores[match.group(1)] = tuple(values)
    return cores


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="units to write, all by default")
    args = parser.parse_args()
    cores = read_cores(SYN_DIR / "config.mk")
    for unit in args.units or UNITS:
        if unit not in cores:
            sys.exit(f"{unit}: no CORE_{unit} in syn/config.mk")
        placements = place_unit(UNITS[unit], cores[unit])
        print(write_unit(unit, placements, cores[unit]).relative_to(SYN_DIR.parent))


if __name__ == "__main__":
    main()
