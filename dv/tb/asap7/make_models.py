#!/usr/bin/env python3
# =============================================================================
# make_models.py : writes the ASAP7 macro model shells
# =============================================================================

"""Write one shell per macro shape that the RAM wrappers can pick.

Each shell has the ports of the platform's Liberty view, in its order, and
holds the shared behavioural model. Run from any directory: the shells are
written next to this script.
"""

from pathlib import Path

FAKERAM = [(64, 21), (64, 25), (64, 28), (64, 256), (128, 64), (256, 32), (256, 34),
           (256, 256), (2048, 39)]
FAKEREGFILE = [(32, 46), (64, 64), (128, 64)]

RULE = "// " + "=" * 77


def shell(name, words, bits, ports, model, connections):
    # msb columns right-aligned, as the formatter lays them out
    msb = {"addr": str((words - 1).bit_length() - 1), "data": str(bits - 1)}
    msb_pad = max(len(value) for value in msb.values())
    port_lines = []
    for direction, port, kind in ports:
        width = f"[{msb[kind].rjust(msb_pad)}:0]" if kind in msb else " " * (msb_pad + 4)
        port_lines.append(f"    {direction:6s} logic {width} {port}")
    name_pad = max(len(port) for port in connections)
    conn_lines = [f"      .{port.ljust(name_pad)}({port})" for port in connections]
    return "\n".join([
        RULE,
        f"// {name}.sv : simulation model of the ASAP7 macro, written by make_models.py",
        RULE,
        "",
        f"module {name} (",
        ",\n".join(port_lines),
        ");",
        "",
        f"  {model} #(",
        f"      .Words({words}),",
        f"      .Bits ({bits})",
        "  ) u_model (",
        ",\n".join(conn_lines),
        "  );",
        "",
        "endmodule",
        "",
    ])


def main():
    here = Path(__file__).resolve().parent
    ram_ports = [("input", "clk", "bit"), ("output", "rd_out", "data"),
                 ("input", "we_in", "bit"), ("input", "ce_in", "bit"),
                 ("input", "addr_in", "addr"), ("input", "wd_in", "data")]
    regfile_ports = [("input", "rclk", "bit"), ("input", "wclk", "bit"),
                     ("output", "rdata_out", "data"), ("input", "wen_in", "bit"),
                     ("input", "ren_in", "bit"), ("input", "raddr_in", "addr"),
                     ("input", "waddr_in", "addr"), ("input", "wdata_in", "data"),
                     ("input", "wmask_in", "data")]
    for words, bits in FAKERAM:
        name = f"fakeram7_{words}x{bits}"
        text = shell(name, words, bits, ram_ports, "sbq_fakeram_model",
                     ["clk", "ce_in", "we_in", "addr_in", "wd_in", "rd_out"])
        (here / f"{name}.sv").write_text(text)
    for words, bits in FAKEREGFILE:
        name = f"fakeregfile_{words}x{bits}"
        text = shell(name, words, bits, regfile_ports, "sbq_fakeregfile_model",
                     ["rclk", "wclk", "wen_in", "ren_in", "raddr_in", "waddr_in", "wdata_in",
                      "wmask_in", "rdata_out"])
        (here / f"{name}.sv").write_text(text)


if __name__ == "__main__":
    main()
