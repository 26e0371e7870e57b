#!/usr/bin/env python3
"""Write the job context proofs' stubs and register list from the RTL.

ctx_stubs.sv holds port-only copies of the context's stateful submodules.
Each packs its inputs into ins and drives its outputs from outs, which is left
undriven and so becomes a free input; the miter assumes outs equal in both
copies while it asserts ins equal. ctx_regs.svh asserts every other register
of the context equal in both copies.
"""
import re
import sys

SUBMODULES = ["ozp_exp_job", "ozp_exp_chains"]

# Registers the miter treats itself, one per mutant
MUTATED = ["base_bad_reg", "loaded_reg"]


def stub(path, name):
    text = open(path).read()
    header = re.search(r"^module " + name + r"\b.*?^\);", text, re.M | re.S).group(0)
    lines, inputs, outputs = [], [], []
    for line in header.split("\n"):
        code = line.split("//")[0].rstrip()
        if not code.strip():
            continue
        port = re.match(r"\s*(input|output)\s+(?:wire|reg)?\s*(?:\[[^]]*\])?\s*(\w+)\s*,?$", code)
        if port:
            direction, signal = port.groups()
            if direction == "input" and signal not in ("clk", "rst_n"):
                inputs.append(signal)
            if direction == "output":
                outputs.append(signal)
            code = re.sub(r"output\s+reg\b", "output wire", code)
        lines.append(code)
    return "\n".join(lines + [
        "",
        f"  wire [$bits({{{', '.join(inputs)}}})-1:0] ins;",
        f"  wire [$bits({{{', '.join(outputs)}}})-1:0] outs;",
        "",
        f"  assign ins = {{{', '.join(inputs)}}};",
        f"  assign {{{', '.join(outputs)}}} = outs;",
        "",
        "endmodule",
        ""])


def main():
    rtl, out = sys.argv[1], sys.argv[2]
    with open(f"{out}/ctx_stubs.sv", "w") as handle:
        handle.write("// Written by ctx_gen.py from the RTL for each proof run.\n")
        handle.write('`include "ozp_defs.vh"\n\n')
        for name in SUBMODULES:
            handle.write(stub(f"{rtl}/{name}.v", name) + "\n")

    text = open(f"{rtl}/ozp_exp_ctx.v").read()
    names = re.findall(r"^\s*reg\s+(?:\[[^]]*\]\s*)?(\w+_reg)\b", text, re.M)
    with open(f"{out}/ctx_regs.svh", "w") as handle:
        handle.write("// Written by ctx_gen.py from the RTL for each proof run.\n")
        for name in names:
            if name not in MUTATED:
                handle.write(f"`SAME({name})\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
