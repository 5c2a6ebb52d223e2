#!/usr/bin/env python3
"""Write the eqy jobs of M10, one per step of the QR's Givens schedule.

The schedule is derived here as qr_plan in rtl/bb_qr_pkg.sv derives it, and
checked against the figures that the package's own elaboration check holds.
"""
import glob
import os
import sys

ANTENNAS = 8
COLS = 4
ROWS = ANTENNAS + COLS
IDX_W = (ROWS - 1).bit_length()
COL_W = (COLS - 1).bit_length()
HERE = os.path.dirname(os.path.abspath(__file__))
FILES = ("rtl/bb_pkg.sv rtl/bb_qr_pkg.sv rtl/bb_cordic_gain.sv rtl/bb_cordic_vec.sv "
         "rtl/bb_cordic_rot.sv rtl/bb_qr_delay.sv")

TEMPLATE = """\
# Written by dv/mutants/eqy/M10_steps.py, do not edit.
# M10, step {step} of the Givens schedule (bb_qr.g_step[{step}].u_op)
# The CORDIC cells and delay lines are the same unchanged files on both sides,
# so they stay black boxes and only their inputs are compared. partner_row is
# internal and idle rows never read it, so it is no compare point. The outputs
# and every black-box input still are.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bb_qr_op {params} {files} rtl/bb_qr_op.sv
blackbox bb_cordic* bb_qr_delay*
prep -top bb_qr_op

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top bb_qr_op {params} {files} build/eqy/M10/rtl/bb_qr_op.sv
blackbox bb_cordic* bb_qr_delay*
prep -top bb_qr_op

[match *]
gold-nomatch partner_row*
gate-nomatch partner_row*

# one partition, because the logic between the black boxes is small
[collect *]
group *

[strategy sat]
use sat
depth 5
"""


def plan():
    """(phase rows, lead rows, {row: column}, {lead: partner}) of every step.

    Row 0 is never a second row, so it is never done, and the plan ends with
    the last step that has an operation."""
    at = [0] * ROWS
    phased = [False] * ROWS
    done = [False] * ROWS
    steps = []
    last = 0
    for _ in range(4 * ROWS):
        phase, lead, col, partner = set(), set(), {}, {}
        busy, second = set(), set()

        # pairs of each column, in ascending row order
        for k in range(COLS):
            first = None
            for row in range(ROWS):
                if not done[row] and at[row] == k and phased[row]:
                    if first is None:
                        first = row
                    else:
                        lead.add(first)
                        col[first] = k
                        partner[first] = row
                        busy |= {first, row}
                        second.add(row)
                        first = None

        # phase vectorings
        for row in range(ROWS):
            if not done[row] and not phased[row] and row not in busy:
                phase.add(row)
                col[row] = at[row]
                busy.add(row)

        # a second row moves to its next column or is done
        for row in range(ROWS):
            if row in phase:
                phased[row] = True
            if row in second:
                if at[row] < min(row, COLS - 1):
                    at[row] += 1
                    phased[row] = False
                else:
                    done[row] = True
        steps.append((phase, lead, col, partner))
        if busy:
            last = len(steps)
    return steps[:last]


def check(steps):
    phases = sum(len(s[0]) for s in steps)
    pairs = sum(len(s[1]) for s in steps)
    if (len(steps), phases, pairs) != (14, 42, 38):
        sys.exit(f"M10_steps: {len(steps)} steps, {phases} phases, {pairs} pairs; "
                 "bb_qr_pkg expects 14, 42 and 38")


def bits(rows):
    return f"{ROWS}'b" + "".join("1" if row in rows else "0" for row in reversed(range(ROWS)))


def field(values, width):
    value = sum(v << (width * row) for row, v in values.items())
    return f"{ROWS * width}'h{value:0{(ROWS * width + 3) // 4}x}"


def params(phase, lead, col, partner):
    return (f"-G PHASE={bits(phase)} -G LEAD={bits(lead)} -G COL={field(col, COL_W)} "
            f"-G PARTNER={field(partner, IDX_W)}")


def main():
    steps = plan()
    check(steps)
    for old in glob.glob(os.path.join(HERE, "M10_step*.eqy")):
        os.remove(old)
    for step, values in enumerate(steps):
        text = TEMPLATE.format(step=step, params=params(*values), files=FILES)
        with open(os.path.join(HERE, f"M10_step{step}.eqy"), "w") as out:
            out.write(text)
    print(f"M10_steps: wrote {len(steps)} jobs")


if __name__ == "__main__":
    main()
