#!/usr/bin/env python3
"""Write the port include of tb_gls_reset for one synthesized netlist, and the netlist again
with clk as its only port.

usage: gls_reset_ports.py RUN TOP NETLIST OUT_VH OUT_NETLIST
"""

import fnmatch
import re
import sys

# Data outputs that the reset check leaves out, by the last part of the port name, with the
# reason. A data output only means something under its valid (or strobe), so a netlist may
# leave it unknown after reset. Everything else is a control output and must be known.
DATA = {
    "csr": [("prdata", "read data, sampled only in the access cycle of a read")],
    "enc": [("enc_par_data", "parity ring read data, in the cycle after txf_par_rd")],
    "txf": [
        ("tx_line_data", "line word under tx_line_valid"),
        ("txf_info_data", "info word under txf_info_valid"),
        ("txf_info_index", "under txf_info_valid"),
        ("txf_info_start", "under txf_info_valid"),
        ("txf_info_slot", "under txf_info_valid"),
        ("txf_par_slot", "parity ring read address under txf_par_rd"),
        ("txf_par_index", "parity ring read address under txf_par_rd"),
        ("txf_rs_fec", "RS parity read address under txf_rs_rd"),
    ],
    "rxa": [
        ("rxa_info_data", "info word under rxa_info_valid"),
        ("rxa_info_index", "sideband under rxa_info_valid"),
        ("rxa_info_slot", "sideband under rxa_info_valid"),
        ("rxa_info_blk", "sideband under rxa_info_valid"),
        ("rxa_info_sof", "sideband under rxa_info_valid"),
        ("rxa_info_sync", "sideband under rxa_info_valid"),
        ("rxa_info_rs", "sideband under rxa_info_valid"),
        ("rxa_info_prev_rs", "sideband under rxa_info_valid"),
        ("rxa_info_bypass", "sideband under rxa_info_valid"),
        ("rxa_par_data", "parity word under rxa_par_valid"),
        ("rxa_par_index", "under rxa_par_valid"),
        ("rxa_par_slot", "under rxa_par_valid"),
        ("rxa_par_sync", "under rxa_par_valid"),
        ("rxa_par_last", "under rxa_par_valid"),
    ],
    "syn": [
        ("syn_hand_slot", "valid with the handoff strobes"),
        ("syn_hand_ok", "valid with the handoff strobes"),
        ("syn_col", "syndromes, loaded at the handoff strobes"),
        ("syn_row", "syndromes, loaded at the handoff strobes"),
        ("syn_prow", "syndromes, loaded at the handoff strobes"),
        ("syn_cpar_group", "under syn_cpar_valid"),
        ("syn_cpar_upd", "under syn_cpar_valid"),
    ],
    "bch": [],
    "itr": [
        ("bch_in_syn", "under bch_in_valid"),
        ("bch_in_len", "under bch_in_valid"),
        ("itr_pre_pass", "under itr_pre_valid"),
        ("itr_pre_group", "under itr_pre_valid"),
        ("itr_res_col", "under itr_res_valid"),
        ("itr_res_pass", "under itr_res_valid"),
        ("itr_res_group", "under itr_res_valid"),
        ("itr_res_fail", "under itr_res_valid"),
        ("itr_res_nerr", "under itr_res_valid"),
        ("itr_res_pos", "under itr_res_valid"),
        ("itr_flip_col", "under itr_flip_valid"),
        ("itr_flip_first", "under itr_flip_valid"),
        ("itr_flip_group", "under itr_flip_valid"),
        ("itr_flip_slot", "under itr_flip_valid"),
        ("itr_flip_map", "flip matrix under itr_flip_valid"),
        ("itr_blk_slot", "with itr_blk_start and itr_blk_done"),
        ("itr_blk_decoded", "with itr_blk_done"),
        ("itr_blk_uncorr", "with itr_blk_done"),
    ],
    # Pins of the state and flip modules, cut out of the scheduler
    "itr-own": [
        ("syn_hand_slot", "valid with the handoff strobes"),
        ("syn_hand_ok", "valid with the handoff strobes"),
        ("syn_col", "syndromes, passed on to the state module"),
        ("syn_row", "syndromes, passed on to the state module"),
        ("syn_prow", "syndromes, passed on to the state module"),
        ("syn_cpar_group", "under syn_cpar_valid"),
        ("syn_cpar_upd", "under syn_cpar_valid"),
        ("itr_rd_col_s0", "state read address"),
        ("itr_rd_grp_s0", "state read address"),
        ("itr_upd_grp_s2", "under itr_upd_valid_s2"),
        ("itr_upd_syn_s2", "under itr_upd_valid_s2"),
        ("itr_clr_col_s14", "under itr_clr_valid_s14"),
        ("itr_clr_grp_s14", "under itr_clr_valid_s14"),
        ("itr_clr_lane_s14", "under itr_clr_valid_s14"),
        ("itr_acc_q", "row accumulator of the flip module"),
        ("itr_ev_first_s14", "under itr_ev_valid_s14"),
        ("itr_ev_en_s14", "under itr_ev_valid_s14"),
        ("itr_ev_pos_s14", "under itr_ev_valid_s14"),
    ],
    "itr_state": [("itr_rd_syn_s2", "syndrome read data, two cycles after its read")],
    "itr_flip": [
        ("itr_flip_map", "flip matrix, under the scheduler's itr_flip_valid"),
        ("itr_acc_q", "row accumulator, read by the state module at its folds"),
    ],
    "buf": [
        ("buf_rd_slot", "with buf_rd_start"),
        ("buf_out_data", "info word under buf_out_valid"),
        ("buf_pm_start_slot", "with buf_pm_start"),
        ("buf_pm_info_slot", "under buf_pm_info_valid"),
        ("buf_pm_info_data", "under buf_pm_info_valid"),
        ("buf_pm_info_mask", "under buf_pm_info_valid"),
        ("buf_pm_rs_*", "taken only with buf_pm_info_valid"),
        ("buf_pm_rpar_slot", "under buf_pm_rpar_valid"),
        ("buf_pm_rpar_data", "under buf_pm_rpar_valid"),
        ("buf_pm_rpar_mask", "under buf_pm_rpar_valid"),
        ("buf_pm_cpar_slot", "under buf_pm_cpar_valid"),
        ("buf_pm_cpar_data", "under buf_pm_cpar_valid"),
        ("buf_pm_cpar_mask", "under buf_pm_cpar_valid"),
        ("buf_pm_done_slot", "with buf_pm_done"),
        ("buf_pm_done_decoded", "with buf_pm_done"),
        ("buf_pm_done_uncorr", "with buf_pm_done"),
    ],
    # Parts of cgf_buf laid out on their own
    "buf_delay": [
        ("buf_dly_rd_data_q", "info word under buf_dly_rd_valid_q"),
        ("buf_dly_rd_index_q", "under buf_dly_rd_valid_q"),
        ("buf_dly_rd_slot_q", "under buf_dly_rd_valid_q"),
        ("buf_dly_rd_base_q", "under buf_dly_rd_valid_q"),
        ("buf_dly_rd_pos_q", "under buf_dly_rd_valid_q"),
        ("buf_dly_rd_sof_q", "under buf_dly_rd_valid_q"),
        ("buf_dly_rd_sync_q", "under buf_dly_rd_valid_q"),
        ("buf_dly_rd_rs_q", "under buf_dly_rd_valid_q"),
        ("buf_dly_rd_bypass_q", "under buf_dly_rd_valid_q"),
    ],
    "buf_rs": [
        ("buf_rs_err_s10", "flag of the word under buf_rs_word_s10"),
        ("buf_rs_mask_s10", "correction mask of the word under buf_rs_word_s10"),
        ("buf_rs_split_s10", "taken only with a readout word"),
        ("buf_rs_start_s10", "taken only with a readout word"),
        ("buf_rs_end_s10", "taken only with a readout word"),
        ("buf_rs_row_dec_s10", "under buf_rs_row_s10"),
        ("buf_rs_symbols_s10", "under buf_rs_row_s10"),
        ("buf_rs_corr_s10", "under buf_rs_row_s10"),
        ("buf_rs_uncorr_s10", "under buf_rs_row_s10"),
        ("buf_rs_fec_ones_s10", "under buf_rs_row_s10"),
        ("buf_rs_fec_zeros_s10", "under buf_rs_row_s10"),
    ],
    "rvt": [
        ("rvt_undo_row", "under rvt_undo_valid"),
        ("rvt_flip_map", "bounded flip matrix, under the scheduler's itr_flip_valid"),
    ],
    "rs": [
        ("rs_enc_data", "RS parity word, in the cycle after txf_rs_rd"),
        ("rs_rec_slot", "under rs_rec_valid"),
        ("rs_rec_frow", "under rs_rec_valid"),
        ("rs_rec_dec", "under rs_rec_valid"),
        ("rs_rec_uncorr", "under rs_rec_valid"),
        ("rs_rec_ent_*", "corrections under rs_rec_valid"),
        ("rs_rec_symbols", "under rs_rec_valid"),
        ("rs_rec_corr_cws", "under rs_rec_valid"),
        ("rs_rec_uncorr_cws", "under rs_rec_valid"),
        ("rs_rec_fec_ones", "under rs_rec_valid"),
        ("rs_rec_fec_zeros", "under rs_rec_valid"),
    ],
    "pm": [],
    "regen_link": [
        ("rgn_s_tdata", "info word under rgn_s_tvalid"),
        ("rgn_s_tuser", "frame start mark under rgn_s_tvalid"),
    ],
}

# The tops, cut at the unit pins, take every unit's list and their own ports
TOP_DATA = [
    ("tx_line_data", "line word under tx_line_valid"),
    ("m_axis_tdata", "client word under m_axis_tvalid"),
    ("m_axis_tuser", "flags of the client word under m_axis_tvalid"),
]
DATA["itr-own"] = DATA["itr"] + DATA["itr-own"]
DATA["term"] = TOP_DATA + [rule for unit in DATA.values() for rule in unit]
DATA["regen"] = DATA["term"]

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*;")


def read_ports(netlist, top):
    """Ports of top in declaration order as (direction, name, width, split). A port that the
    netlist has split into bits (name[i]) is joined again, and split lists its bits."""
    ports = []
    index = {}
    inside = False
    with open(netlist) as text:
        for line in text:
            if not inside:
                inside = re.match(r"^module\s+" + re.escape(top) + r"\s*\(", line) is not None
                continue
            if line.startswith("endmodule"):
                break
            match = PORT.match(line)
            if not match:
                continue
            direction, high, low, name = match.groups()
            if high is not None:
                ports.append((direction, name, abs(int(high) - int(low)) + 1))
                continue
            split = re.match(r"^(\\.+)\[(\d+)\]$", name)
            if split is None:
                ports.append((direction, name, 1))
                continue
            base = split.group(1)
            if base not in index:
                index[base] = len(ports)
                ports.append((direction, base, []))
            ports[index[base]][2].append((int(split.group(2)), ref(name)))
    if not inside:
        sys.exit(f"gls_reset_ports: no module {top} in {netlist}")
    joined = []
    for direction, name, bits in ports:
        if isinstance(bits, int):
            joined.append((direction, name, bits, None))
        else:
            split = [bit for _, bit in sorted(bits, reverse=True)]
            joined.append((direction, name, len(split), split))
    return joined


WIRE = re.compile(r"^(\s*)wire(\s+(?:\[\d+:\d+\]\s*)?)(\\\S+|[A-Za-z_][\w$]*)(\s*;.*)$")


def strip_ports(netlist, top, inputs, out):
    """Copy the netlist with every port of top but clk turned into an inner net. Icarus binds
    a port in time that grows with the square of the port count, and a top cut at its unit
    pins has over 200,000 of them, so the testbench reaches the nets by hierarchical name."""
    inner = set(inputs)
    inside = False
    header = False
    with open(netlist) as text, open(out, "w") as copy:
        for line in text:
            if not inside and re.match(r"^module\s+" + re.escape(top) + r"\s*\(", line):
                inside = True
                header = True
                copy.write(f"module {top}(clk);\n")
            if header:
                header = not line.rstrip().endswith(");")
                continue
            if inside:
                if line.startswith("endmodule"):
                    inside = False
                match = PORT.match(line)
                if match and match.group(4) != "clk":
                    continue
                match = WIRE.match(line)
                if match and match.group(3) in inner:
                    line = f"{match.group(1)}reg{match.group(2)}{match.group(3)}{match.group(4)}\n"
            copy.write(line)


def ref(name):
    return name + " " if name.startswith("\\") else name


def leaf(name):
    return name.lstrip("\\").split(".")[-1]


def main():
    run, top, netlist, out, out_netlist = sys.argv[1:6]
    rules = DATA.get(run)
    if rules is None:
        sys.exit(f"gls_reset_ports: no data output list for {run}")
    ports = read_ports(netlist, top)
    if ("input", "clk", 1, None) not in ports:
        sys.exit(f"gls_reset_ports: {top} has no clk input")
    if any(direction == "inout" for direction, _, _, _ in ports):
        sys.exit(f"gls_reset_ports: {top} has an inout port")

    inputs = [port[1:] for port in ports if port[0] == "input" and port[1] != "clk"]
    outputs = [port[1:] for port in ports if port[0] == "output"]
    resets = [name for name, width, split in inputs if width == 1 and re.search(r"(rst_n|presetn)$", leaf(name))]
    data = []
    controls = []
    for name, width, split in outputs:
        reasons = [why for pattern, why in rules if fnmatch.fnmatchcase(leaf(name), pattern)]
        (data if reasons else controls).append((name, width, split, reasons[:1]))
    if run not in ("term", "regen"):
        for pattern, _ in rules:
            if not any(fnmatch.fnmatchcase(leaf(name), pattern) for name, _, _ in outputs):
                sys.exit(f"gls_reset_ports: data output {pattern} of {run} is not a port of {top}")

    def whole(name, split):
        bits = [ref(name)] if split is None else split
        return "{" + ", ".join(f"u_gate.{bit}" for bit in bits) + "}"

    def label(name):
        return name.lstrip("\\")

    lines = [f"// Ports of {top}, from its netlist"]
    lines.append(f'localparam [8*32-1:0] UNIT = "{run}";')
    lines.append(f"localparam integer CONTROL_PORTS = {len(controls)};")
    lines.append(f"localparam integer CONTROL_BITS = {sum(port[1] for port in controls)};")
    lines.append(f"localparam integer DATA_PORTS = {len(data)};")
    lines.append(f"localparam integer RESET_PORTS = {len(resets)};")
    lines.append("")
    input_nets = []
    for name, width, split in inputs:
        input_nets.extend(split if split is not None else [ref(name)])
    strip_ports(netlist, top, [net.rstrip() for net in input_nets], out_netlist)
    lines.append(f"{top} u_gate (.clk(clk));")
    lines.append("")

    lines.append("task drive_inputs;")
    lines.append("  begin")
    for name, width, split in inputs:
        if name in resets:
            continue
        if split is not None:
            lines.extend(f"    u_gate.{bit} = 1'b0;" for bit in split)
        else:
            lines.append(f"    u_gate.{ref(name)} = {width}'d0;")
    lines.append("  end")
    lines.append("endtask")
    lines.append("")
    lines.append("task drive_resets(input level);")
    lines.append("  begin")
    for name in resets:
        lines.append(f"    u_gate.{ref(name)} = level;")
    lines.append("  end")
    lines.append("endtask")
    lines.append("")
    lines.append("task check_controls;")
    lines.append("  begin")
    for name, _, split, _ in controls:
        lines.append(f'    if (^{whole(name, split)} === 1\'bx) control_unknown("{label(name)}");')
    lines.append("  end")
    lines.append("endtask")
    lines.append("")
    lines.append("task count_data;")
    lines.append("  begin")
    for name, _, split, reasons in data:
        lines.append(f"    // {reasons[0]}")
        lines.append(f'    if (^{whole(name, split)} === 1\'bx) data_unknown("{label(name)}");')
    lines.append("  end")
    lines.append("endtask")
    with open(out, "w") as text:
        text.write("\n".join(lines) + "\n")
    print(f"gls_reset_ports: {top}, {len(inputs)} inputs ({len(resets)} resets), "
          f"{len(controls)} control and {len(data)} data outputs")


if __name__ == "__main__":
    main()
