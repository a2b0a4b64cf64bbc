import os

M128 = (1 << 128) - 1


def make_desc(src, dst, ipv4, frame_len=64, dst_port=80, protocol=6, src_port=40000, ingress_port=0, junk=0):
    """Descriptor word. junk fills the bits the meter ignores (upper IPv4 address bits, reserved fields)."""
    if ipv4:
        src = (src & 0xFFFFFFFF) | ((junk & ((1 << 96) - 1)) << 32)
        dst = (dst & 0xFFFFFFFF) | (((junk >> 17) & ((1 << 96) - 1)) << 32)
    word = src & M128
    word |= (dst & M128) << 128
    word |= (1 if ipv4 else 0) << 256
    word |= ((junk >> 5) & 0x7F) << 257
    word |= (src_port & 0xFFFF) << 264
    word |= (dst_port & 0xFFFF) << 280
    word |= (protocol & 0xFF) << 296
    word |= (ingress_port & 0xFFFF) << 304
    word |= (frame_len & 0xFFFF) << 320
    word |= ((junk >> 40) & 0xFFFF) << 336
    return word


def frame_len_of(desc):
    return (desc >> 320) & 0xFFFF


class Stim:
    """Stimulus lines of one scenario, kept in the order they are added within a cycle."""

    def __init__(self, profile="full"):
        self.profile = profile
        self.lines = []
        self.notes = []

    def note(self, text):
        self.notes.append(text)

    def t(self, cycle, ns, inc):
        self.lines.append(("T", cycle, ns, inc))

    def h(self, cycle, desc):
        self.lines.append(("H", cycle, desc))

    def vr(self, cycle, value):
        self.lines.append(("VR", cycle, value))

    def er(self, cycle, value):
        self.lines.append(("ER", cycle, value))

    def w(self, cycle, addr, data, strb=0xF):
        self.lines.append(("W", cycle, addr, data & 0xFFFFFFFF, strb))

    def rd(self, cycle, addr):
        self.lines.append(("RD", cycle, addr))

    def rst(self, cycle, length):
        self.lines.append(("RST", cycle, length))

    def sorted_lines(self):
        return sorted(self.lines, key=lambda line: line[1])


def format_stim(line):
    tag = line[0]
    if tag == "T":
        return f"T {line[1]} {line[2]:x} {line[3]}"
    if tag == "H":
        return f"H {line[1]} {line[2]:088x}"
    if tag in ("VR", "ER"):
        return f"{tag} {line[1]} {line[2]}"
    if tag == "W":
        text = f"W {line[1]} {line[2]:x} {line[3]:x}"
        return text if line[4] == 0xF else text + f" {line[4]:x}"
    if tag == "RD":
        return f"RD {line[1]} {line[2]:x}"
    if tag == "RST":
        return f"RST {line[1]} {line[2]}"
    if tag == "END":
        return f"END {line[1]}"
    raise ValueError(line)


def write_files(folder, name, profile, lines, result, notes=()):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        handle.write(f"# profile {profile}\n")
        handle.write(f"# test {name}\n")
        for note in notes:
            handle.write(f"# {note}\n")
        for line in lines:
            handle.write(format_stim(line) + "\n")
    with open(os.path.join(folder, "exp_accept.txt"), "w") as handle:
        handle.writelines(f"{cycle}\n" for cycle in result.accepts)
    with open(os.path.join(folder, "exp_verdict.txt"), "w") as handle:
        handle.writelines(f"{cycle} {value:04x}\n" for cycle, value in result.verdicts)
    with open(os.path.join(folder, "exp_event.txt"), "w") as handle:
        handle.writelines(f"{cycle} {value:032x}\n" for cycle, value in result.events)
    with open(os.path.join(folder, "exp_axi.txt"), "w") as handle:
        for entry in sorted(result.axi, key=lambda entry: entry[1]):
            if entry[0] == "B":
                handle.write(f"B {entry[1]} {entry[2]}\n")
            else:
                handle.write(f"R {entry[1]} {entry[2]} {entry[3]:x}\n")
