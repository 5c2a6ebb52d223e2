#!/usr/bin/env python3
"""Run the synthesis lint and fail on any warning that elab_accepted.txt does not accept."""
import argparse
import re
import subprocess
import sys

# gatesyn reports "Warning: [SV-276] file:line: text" and "Error: [CODE] ..."
MESSAGE = re.compile(r"^(Warning|Error):\s*\[([A-Z]+-\d+)\]\s*(.*)$")


def read_accepted(path):
    """Rows of code, pattern and reason; a row without a reason is refused."""
    rows = []
    for number, line in enumerate(open(path), 1):
        line = line.rstrip("\n")
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"elab_check: {path}:{number}: expected code, pattern and reason, tab-separated")
        code, pattern, reason = (field.strip() for field in fields)
        rows.append({"code": code, "pattern": re.compile(pattern), "reason": reason,
                     "where": f"{path}:{number}", "used": 0})
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--accepted", required=True, help="accepted warnings with their reasons")
    parser.add_argument("command", nargs=argparse.REMAINDER, help="-- then the lint command")
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        sys.exit("elab_check: no command given")

    accepted = read_accepted(args.accepted)
    try:
        run = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    except OSError as error:
        sys.exit(f"elab_check: cannot run {command[0]}: {error}")
    sys.stdout.write(run.stdout)

    refused = []
    for line in run.stdout.splitlines():
        match = MESSAGE.match(line.strip())
        if not match:
            continue
        kind, code, text = match.groups()
        row = None
        if kind == "Warning":
            row = next((r for r in accepted if r["code"] == code and r["pattern"].search(text)), None)
        if row:
            row["used"] += 1
        else:
            refused.append(line.strip())

    unused = [r for r in accepted if r["used"] == 0]
    for line in refused:
        print(f"elab_check: not accepted: {line}")
    for row in unused:
        print(f"elab_check: {row['where']}: accepted {row['code']} no longer reported, remove it")
    if run.returncode != 0:
        print(f"elab_check: the lint exited with {run.returncode}")
        return 1
    if refused or unused:
        return 1
    print(f"elab_check: clean, {sum(r['used'] for r in accepted)} accepted warnings")
    return 0


if __name__ == "__main__":
    sys.exit(main())
