#!/usr/bin/env python3
import json
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = ROOT / "dv" / "mutants" / "equiv"
NAME = re.compile(r"^[A-Za-z_]\w*(\[\d+\])*(\.[A-Za-z_]\w*(\[\d+\])*)*$")


def load_row(identifier):
    lines = (ROOT / "dv" / "mutants" / "mutants.tsv").read_text().splitlines()
    header = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(header, line.split("\t")))
        if row.get("id") == identifier:
            return row
    sys.exit(f"{identifier}: not in mutants.tsv")


def load_config(identifier):
    path = HERE / f"{identifier}.miter"
    if not path.exists():
        sys.exit(f"{identifier}: no configuration {path.relative_to(ROOT)}")
    config = {"top": None, "files": [], "params": [], "depth": "8", "rams": "cut"}
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        key, values = words[0], words[1:]
        if key == "top":
            config["top"] = values[0]
        elif key == "files":
            config["files"] += values
        elif key == "param":
            config["params"].append((values[0], values[1]))
        elif key == "reach_depth":
            config["depth"] = values[0]
        elif key == "rams" and values[0] in ("cut", "model"):
            config["rams"] = values[0]
        else:
            sys.exit(f"{identifier}: unknown key {key} in {path.name}")
    if config["top"] is None or not config["files"]:
        sys.exit(f"{identifier}: {path.name} needs top and files")
    return config


def make_mutant(row, config, work):
    copy = work / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy)

    target = work / row["file"]
    text = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(text) or text[number - 1].strip() != row["old"]:
        sys.exit(f"{row['id']}: line {number} of {row['file']} no longer holds the original text")
    text[number - 1] = text[number - 1].replace(row["old"], row["new"])
    target.write_text("".join(text))

    # unit modules get a suffix so that both designs can be read together
    units = [f for f in config["files"] if f.startswith("rtl/units/")]
    if row["file"] not in units:
        sys.exit(f"{row['id']}: {row['file']} is not among the files of {config['top']}")
    names = []
    for unit in units:
        names += re.findall(r"^\s*module\s+(\w+)", (ROOT / unit).read_text(), re.M)
    pattern = re.compile(r"\b(" + "|".join(map(re.escape, names)) + r")\b")
    mutated = []
    for unit in units:
        path = work / unit
        path.write_text(pattern.sub(r"\1_mutant", path.read_text()))
        mutated.append(path)
    return mutated


def ram_sources(config):
    if config["rams"] == "cut":
        return [HERE / "ram_cut.v"]
    return [ROOT / "rtl" / "common" / name for name in ("erh_ram_flops.v", "erh_ram_1rw.v", "erh_ram_1r1w.v")]


def slang_command(files, config):
    params = " ".join(f"-G {name}={value}" for name, value in config["params"])
    return f"read_slang -I {ROOT / 'rtl' / 'include'} {params} {' '.join(map(str, files))} --top {config['top']}"


def inspect(config, work):
    sources = [ROOT / f for f in config["files"]] + ram_sources(config)
    script = "; ".join([
        slang_command(sources, config),
        f"hierarchy -top {config['top']}",
        f"write_json {work / 'ports.json'}",
        "flatten",
        f"write_json {work / 'flat.json'}",
    ])
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("yosys could not read the original design\n" + result.stdout + result.stderr)
    ports = json.loads((work / "ports.json").read_text())["modules"][config["top"]]["ports"]
    flat = json.loads((work / "flat.json").read_text())["modules"][config["top"]]
    return ports, flat


def bit_names(flat):
    owner = {}
    for name, net in flat["netnames"].items():
        if net.get("hide_name") or not NAME.match(name):
            continue
        offset = net.get("offset", 0)
        upto = net.get("upto", 0)
        width = len(net["bits"])
        for position, bit in enumerate(net["bits"]):
            if isinstance(bit, str) or bit in owner:
                continue
            index = offset + (width - 1 - position if upto else position)
            owner[bit] = (name, index, width, offset)
    return owner


def scratch_names(config):
    # function variables and loop counters are written before they are read, and a reference into a
    # function from outside gives its variables a second driver
    functions = set()
    counters = set()
    for name in config["files"]:
        text = (ROOT / name).read_text()
        functions |= set(re.findall(r"\b(?:function|task)\s+(?:automatic\s+)?(?:signed\s+)?(?:\[[^\]]*\]\s*)?(\w+)", text))
        for declaration in re.findall(r"\binteger\s+([\w\s,]+);", text):
            counters |= {word.strip() for word in declaration.split(",")}
    return functions, counters


def unreset_state(flat, config):
    # registers without a reset start from the same unknown value in both designs
    functions, counters = scratch_names(config)
    owner = bit_names(flat)
    chosen = {}
    missing = 0
    memories = []
    for cell in flat["cells"].values():
        kind = cell["type"]
        if kind in ("$dff", "$dffe"):
            for bit in cell["connections"]["Q"]:
                if isinstance(bit, str):
                    continue
                if bit not in owner:
                    missing += 1
                    continue
                name, index, width, offset = owner[bit]
                chosen.setdefault((name, width, offset), set()).add(index)
    # a memory without write ports holds a constant table
    written = {c["parameters"]["MEMID"].lstrip("\\") for c in flat["cells"].values() if c["type"].startswith("$memwr")}
    for memid, memory in flat.get("memories", {}).items():
        if memid not in written:
            continue
        if not NAME.match(memid):
            sys.exit(f"memory {memid} has no name that the miter can reach")
        memories.append((memid, int(memory.get("start_offset", 0)), int(memory["size"])))
    if missing:
        sys.exit(f"{missing} register bits without a reset have no name that the miter can reach")
    terms = []
    for (name, width, offset), indices in sorted(chosen.items()):
        parts = [re.sub(r"\[\d+\]", "", part) for part in name.split(".")]
        if functions & set(parts) or parts[-1] in counters:
            continue
        if len(indices) == width:
            terms.append(name)
        else:
            terms += [f"{name}[{i}]" for i in sorted(indices)]
    return terms, memories


def ram_cuts(flat):
    cuts = []
    for name in flat["netnames"]:
        if name.endswith(".ram_free"):
            path = name[: -len(".ram_free")]
            kind = "1r1w" if f"{path}.ram_rd_en" in flat["netnames"] else "1rw"
            cuts.append((kind, path))
    return sorted(cuts)


def write_miter(config, ports, terms, memories, cuts, work):
    top = config["top"]
    params = ", ".join(f".{name}({value})" for name, value in config["params"])
    params = f" #({params})" if params else ""

    def width(port):
        bits = len(port["bits"])
        return f"[{bits - 1}:0] " if bits > 1 else ""

    lines = [f"module {top}_miter ("]
    inputs = [(n, p) for n, p in ports.items() if p["direction"] == "input"]
    outputs = [(n, p) for n, p in ports.items() if p["direction"] == "output"]
    if any(p["direction"] not in ("input", "output") for p in ports.values()):
        sys.exit("inout ports are not handled")
    lines.append(",\n".join(f"    input wire {width(p)}{n}" for n, p in inputs))
    lines += [");", ""]
    for n, p in outputs:
        lines.append(f"  wire {width(p)}gold_{n};")
        lines.append(f"  wire {width(p)}gate_{n};")
    lines.append("")

    for label, module in (("gold", top), ("gate", f"{top}_mutant")):
        connections = [f"      .{n}({n})" for n, _ in inputs] + [f"      .{n}({label}_{n})" for n, _ in outputs]
        lines.append(f"  {module}{params} {label} (")
        lines.append(",\n".join(connections))
        lines += ["  );", ""]

    lines += [
        "  reg init = 1'b1;",
        "  reg [3:0] run = 4'd0;",
        "",
        "  always @(posedge clk) begin",
        "    init <= 1'b0;",
        "    if (rst_n && run != 4'hf) run <= run + 4'd1;",
        "  end",
        "",
        "  always @* begin",
        "    if (init) begin",
        "      assume (!rst_n);",
    ]
    for term in terms:
        lines.append(f"      assume (gold.{term} == gate.{term});")
    for memid, start, size in memories:
        for word in range(start, start + size):
            lines.append(f"      assume (gold.{memid}[{word}] == gate.{memid}[{word}]);")
    lines += ["    end", "  end", ""]

    lines.append("  always @* begin")
    for kind, path in cuts:
        gold, gate = f"gold.{path}", f"gate.{path}"
        if kind == "1rw":
            lines += [
                f"    assume ({gold}.ram_rdata == {gate}.ram_rdata);",
                f"    assert ({gold}.ram_en == {gate}.ram_en);",
                f"    assert (!{gold}.ram_en || {gold}.ram_we == {gate}.ram_we);",
                f"    assert (!{gold}.ram_en || {gold}.ram_addr == {gate}.ram_addr);",
                f"    assert (!({gold}.ram_en && {gold}.ram_we) || {gold}.ram_wdata == {gate}.ram_wdata);",
            ]
        else:
            lines += [
                f"    assume ({gold}.ram_rd_data == {gate}.ram_rd_data);",
                f"    assert ({gold}.ram_rd_en == {gate}.ram_rd_en);",
                f"    assert (!{gold}.ram_rd_en || {gold}.ram_rd_addr == {gate}.ram_rd_addr);",
                f"    assert ({gold}.ram_wr_en == {gate}.ram_wr_en);",
                f"    assert (!{gold}.ram_wr_en || {gold}.ram_wr_addr == {gate}.ram_wr_addr);",
                f"    assert (!{gold}.ram_wr_en || {gold}.ram_wr_data == {gate}.ram_wr_data);",
            ]
    for n, _ in outputs:
        lines.append(f"    assert (gold_{n} == gate_{n});")
    lines += ["  end", ""]

    lines += [
        "`ifdef REACH",
        "  always @* cover (run == 4'd" + str(int(config["depth"]) - 2) + ");",
        "`endif",
        "",
        "endmodule",
    ]
    (work / "miter.sv").write_text("\n".join(lines) + "\n")


def write_sby(config, mutated, work):
    gold = [ROOT / f for f in config["files"]]
    gate = mutated + [ROOT / f for f in config["files"] if not f.startswith("rtl/units/")]
    sources = gold + gate + ram_sources(config) + [work / "miter.sv"]
    top = f"{config['top']}_miter"
    read = slang_command(sources, {**config, "top": top, "params": []})
    text = f"""[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth {config['depth']}

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
prove: {read}
reach: {read} -D REACH
prep -flatten -top {top}
memory_map
opt -keepdc -fast
prove: techmap
prove: opt -fast
setundef -zero
"""
    (work / "miter.sby").write_text(text)


def main():
    identifier, work = sys.argv[1], pathlib.Path(sys.argv[2]).resolve()
    work.mkdir(parents=True, exist_ok=True)
    row = load_row(identifier)
    config = load_config(identifier)
    mutated = make_mutant(row, config, work)
    ports, flat = inspect(config, work)
    if "clk" not in ports or "rst_n" not in ports:
        sys.exit(f"{config['top']} has no clk and rst_n")
    terms, memories = unreset_state(flat, config)
    cuts = ram_cuts(flat)
    write_miter(config, ports, terms, memories, cuts, work)
    write_sby(config, mutated, work)
    print(f"{identifier}: {config['top']}, {len(terms)} unreset registers and {len(memories)} memories tied, "
          f"{len(cuts)} memory cuts")


if __name__ == "__main__":
    main()
