#!/usr/bin/env python3
"""Write the eqy jobs of M10, one per step of the QR's Givens schedule."""
import os

ROWS = 8
COLS = 4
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


def steps():
    """(phase, column, lead rows, {lead: partner}) of every step, in order."""
    for col in range(COLS):
        yield True, col, list(range(col, ROWS)), {}
        order = list(range(col, ROWS))
        while len(order) > 1:
            pairs = {order[i]: order[i + 1] for i in range(0, len(order) - 1, 2)}
            yield False, col, sorted(pairs), pairs
            order = order[::2]


def params(phase, col, lead, pairs):
    index_w = (ROWS - 1).bit_length()
    lead_bits = sum(1 << row for row in lead)
    partner_bits = sum(q << (index_w * p) for p, q in pairs.items())
    return (f"-G PHASE={int(phase)} -G COL={col} -G LEAD={ROWS}'b{lead_bits:0{ROWS}b} "
            f"-G PARTNER={ROWS * index_w}'h{partner_bits:0{(ROWS * index_w + 3) // 4}x}")


def main():
    names = []
    for step, (phase, col, lead, pairs) in enumerate(steps()):
        name = f"M10_step{step}.eqy"
        text = TEMPLATE.format(step=step, params=params(phase, col, lead, pairs), files=FILES)
        with open(os.path.join(HERE, name), "w") as out:
            out.write(text)
        names.append(name)
    print(f"M10_steps: wrote {len(names)} jobs")


if __name__ == "__main__":
    main()
