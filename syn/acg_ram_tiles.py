#!/usr/bin/env python3
"""RAM arrays of acg_top and the ASAP7 macros the RAM wrappers build them from.

Elaborates acg_top with slang (configuration --cfg, ACG_ASAP7 and SYNTHESIS defined, the
ASAP7 mapping and macro model lists added) and walks the elaborated design (slang's AST in
JSON): every acg_ram_sp / acg_ram_1r1w instance with its words and width and either the
macro instances found under it (module name and count) or "flops" (the wrapper kept the
behavioral array). The macros are counted from the elaborated instances, so the figures are
the choice of acg_asap7_pkg as the RTL makes it. Prints one line per RAM and the macro count
per unit (the unit is the instance of acg_top, a front end or lane counted once per copy).
Fails when slang fails or when the design holds no RAM wrapper.
Run from the repository root: python3 syn/acg_ram_tiles.py --cfg main
"""

import argparse
import collections
import json
import pathlib
import subprocess
import sys
import tempfile

WRAPPERS = ("acg_ram_sp", "acg_ram_1r1w")
MACRO_PREFIX = ("fakeram", "fakeregfile")


def fail(msg):
    print(f"acg_ram_tiles: {msg}", file=sys.stderr)
    sys.exit(1)


def elaborate(cfg, out):
    cmd = ["slang", "-q", "--timescale=1ps/1ps", "-Irtl/common", "-f", "rtl/top/acg_top.f",
           "-f", "rtl/common/tech/asap7/asap7.f", "-f",
           "rtl/common/tech/asap7/models/models.f", "--top", "acg_top",
           f"-DACG_CFG=acg_pkg::ACG_CFG_{cfg.upper()}", "-DACG_ASAP7", "-DSYNTHESIS",
           "--ast-json", str(out)]
    if subprocess.run(cmd).returncode != 0:
        fail("slang failed")
    return json.loads(out.read_text())


class Walker:
    def __init__(self, ast):
        self.bodies = {}
        self.rams = []  # (path, wrapper, words, width, Counter of macro names)
        self._index(ast)
        self.ast = ast

    def _index(self, n):
        if isinstance(n, dict):
            if n.get("kind") == "InstanceBody" and "addr" in n:
                self.bodies[str(n["addr"])] = n
            for v in n.values():
                self._index(v)
        elif isinstance(n, list):
            for v in n:
                self._index(v)

    def body(self, inst):
        b = inst.get("body", {})
        if isinstance(b, str):
            b = self.bodies[b.split()[0]]
        return b

    def walk(self, n, path, ram=None):
        """Visit n under hierarchical path; ram is the RAM entry being filled, if any."""
        if isinstance(n, list):
            for v in n:
                self.walk(v, path, ram)
            return
        if not isinstance(n, dict):
            return
        kind = n.get("kind")
        if kind == "Instance":
            b = self.body(n)
            p = f"{path}.{n['name']}" if path else n["name"]
            name = b.get("name", "")
            if name.startswith(MACRO_PREFIX):
                if ram is None:
                    fail(f"macro {p} outside a RAM wrapper")
                ram[4][name] += 1
                return
            if name in WRAPPERS and ram is None:
                par = {m["name"]: m.get("value") for m in b.get("members", [])
                       if m.get("kind") == "Parameter"}
                words = int(str(par["WORDS"]).split("'d")[-1])
                width = int(str(par["WIDTH"]).split("'d")[-1])
                ram = [p, name, words, width, collections.Counter()]
                self.rams.append(ram)
            self.walk(b.get("members", []), p, ram)
            return
        if kind == "GenerateBlock":
            if n.get("isUninstantiated"):
                return
            p = f"{path}.{n['name']}" if n.get("name") else path
            self.walk(n.get("members", []), p, ram)
            return
        if kind == "GenerateBlockArray":
            for i, m in enumerate(n.get("members", [])):
                if m.get("kind") == "GenerateBlock" and not m.get("isUninstantiated"):
                    idx = m.get("constructIndex", i)
                    self.walk(m.get("members", []), f"{path}.{n.get('name', '')}[{idx}]", ram)
            return
        for v in n.values():
            if isinstance(v, (dict, list)):
                self.walk(v, path, ram)


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--cfg", required=True, choices=["main", "small"])
    args = ap.parse_args()
    with tempfile.TemporaryDirectory() as tmp:
        ast = elaborate(args.cfg, pathlib.Path(tmp) / "ast.json")
    w = Walker(ast)
    w.walk(ast.get("members", ast), "")
    if not w.rams:
        fail("no RAM wrapper found")
    per_unit = collections.Counter()
    print(f"RAM wrappers of acg_top, {args.cfg} configuration, ACG_ASAP7 (slang elaboration)")
    for path, wrapper, words, width, macros in w.rams:
        parts = path.split(".")
        unit = parts[1] if len(parts) > 1 else path
        n = sum(macros.values())
        per_unit[unit] += n
        tiles = ", ".join(f"{c} x {m}" for m, c in sorted(macros.items())) or "flops"
        print(f"{path:78} {wrapper:12} {words:5d} x {width:<4d} {tiles}")
    print()
    print(f"{'unit':12} {'macros':>6}")
    for unit, n in per_unit.items():
        print(f"{unit:12} {n:6d}")
    print(f"{'total':12} {sum(per_unit.values()):6d}")
    print(f"{len(w.rams)} RAM wrappers, "
          f"{sum(1 for r in w.rams if sum(r[4].values()))} built from macros")


if __name__ == "__main__":
    main()
