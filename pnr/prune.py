#!/usr/bin/env python3
"""Remove a laid-out unit's databases and intermediate files, keeping its logs, reports and results."""
import argparse
import os
import re
import sys
from pathlib import Path

# Patterns relative to the unit's folder, where * stays within one folder and
# ** crosses folders. Anything that matches none of them is removed, so a file
# type that a new flow version adds goes by default.
KEEP = [
    "*.log",
    "flow_vars.txt",
    "signoff.rpt",
    "logs/**",
    "reports/**",
    "synth/*.log",
    "equivalence/*.log",
    "equivalence/exit_status",
    "equivalence/report.json",
    "equivalence/job.yaml",
]


def pattern_regex(pattern):
    parts = re.split(r"(\*\*|\*|\?)", pattern)
    wild = {"**": ".*", "*": "[^/]*", "?": "[^/]"}
    return re.compile("".join(wild.get(part, re.escape(part)) for part in parts) + r"\Z")


KEEP_REGEX = [pattern_regex(pattern) for pattern in KEEP]


def size_text(size):
    for unit in ("B", "KB", "MB", "GB"):
        if size < 1024 or unit == "GB":
            return f"{size:.0f} {unit}" if unit == "B" else f"{size:.1f} {unit}"
        size /= 1024


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--keep", action="append", default=[], type=Path,
                        help="a file or folder to keep besides the fixed list; it must exist")
    args = parser.parse_args()

    folder = args.folder
    if not folder.is_dir() or folder.is_symlink():
        print(f"prune: no unit folder {folder}", file=sys.stderr)
        return 1

    # named files and folders, taken relative to the unit folder
    named = []
    missing = []
    for path in args.keep:
        if not path.exists():
            missing.append(path)
            continue
        try:
            named.append(path.resolve().relative_to(folder.resolve()).as_posix())
        except ValueError:
            print(f"prune: {path} is not inside {folder}", file=sys.stderr)
            return 1

    def kept(relative):
        if any(regex.match(relative) for regex in KEEP_REGEX):
            return True
        return any(relative == name or relative.startswith(name + "/") for name in named)

    # Symbolic links are removed as links and never followed.
    removed = [0, 0]
    left = [0, 0]
    for root, folders, files in os.walk(folder, topdown=False):
        for name in files + [f for f in folders if os.path.islink(os.path.join(root, f))]:
            path = os.path.join(root, name)
            relative = Path(path).relative_to(folder).as_posix()
            size = os.lstat(path).st_size
            if kept(relative):
                left[0] += 1
                left[1] += size
            else:
                os.unlink(path)
                removed[0] += 1
                removed[1] += size
        if root != str(folder) and not os.listdir(root):
            os.rmdir(root)

    print(f"prune {folder}: removed {removed[0]} files ({size_text(removed[1])}), "
          f"kept {left[0]} ({size_text(left[1])})")
    for path in missing:
        print(f"prune: {path} was to be kept but is missing", file=sys.stderr)
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
