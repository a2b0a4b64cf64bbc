import os


class Stim:
    """Stimulus lines of one scenario, kept in the order they are added within a cycle. Register names
    are looked up in REGISTERS."""

    REGISTERS = {}

    def __init__(self, profile="full"):
        self.profile = profile
        self.lines = []
        self.notes = []

    def address(self, reg):
        return self.REGISTERS[reg] if isinstance(reg, str) else reg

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

    def w(self, cycle, reg, data, strb=0xF):
        self.lines.append(("W", cycle, self.address(reg), data & 0xFFFFFFFF, strb))

    def rd(self, cycle, reg):
        self.lines.append(("RD", cycle, self.address(reg)))

    def rst(self, cycle, length):
        self.lines.append(("RST", cycle, length))

    def sorted_lines(self):
        return sorted(self.lines, key=lambda line: line[1])


def format_stim(line, desc_digits=88):
    tag = line[0]
    if tag == "T":
        return f"T {line[1]} {line[2]:x} {line[3]}"
    if tag == "H":
        return f"H {line[1]} {line[2]:0{desc_digits}x}"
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


def parse_stim(path):
    profile = "full"
    lines = []
    with open(path) as handle:
        for raw in handle:
            text = raw.strip()
            if not text:
                continue
            if text.startswith("#"):
                parts = text[1:].split()
                if len(parts) == 2 and parts[0] == "profile":
                    profile = parts[1]
                continue
            parts = text.split()
            tag = parts[0]
            if tag == "T":
                lines.append(("T", int(parts[1]), int(parts[2], 16), int(parts[3])))
            elif tag == "H":
                lines.append(("H", int(parts[1]), int(parts[2], 16)))
            elif tag in ("VR", "ER"):
                lines.append((tag, int(parts[1]), int(parts[2])))
            elif tag == "W":
                strb = int(parts[4], 16) if len(parts) > 4 else 0xF
                lines.append(("W", int(parts[1]), int(parts[2], 16), int(parts[3], 16), strb))
            elif tag == "RD":
                lines.append(("RD", int(parts[1]), int(parts[2], 16)))
            elif tag == "RST":
                lines.append(("RST", int(parts[1]), int(parts[2])))
            elif tag == "END":
                lines.append(("END", int(parts[1])))
            else:
                raise ValueError(f"{path}: cannot parse line {text!r}")
    return profile, lines


def write_files(folder, name, profile, lines, result, notes=(), desc_digits=88, verdict_digits=4,
                event_digits=32):
    """Writes stim.txt and the expected files that the shared testbench reads. The digit counts are the
    block's stream widths in hex."""
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        handle.write(f"# profile {profile}\n")
        handle.write(f"# test {name}\n")
        for note in notes:
            handle.write(f"# {note}\n")
        for line in lines:
            handle.write(format_stim(line, desc_digits) + "\n")
    with open(os.path.join(folder, "exp_accept.txt"), "w") as handle:
        handle.writelines(f"{cycle}\n" for cycle in result.accepts)
    with open(os.path.join(folder, "exp_verdict.txt"), "w") as handle:
        handle.writelines(f"{cycle} {value:0{verdict_digits}x}\n" for cycle, value in result.verdicts)
    with open(os.path.join(folder, "exp_event.txt"), "w") as handle:
        handle.writelines(f"{cycle} {value:0{event_digits}x}\n" for cycle, value in result.events)
    with open(os.path.join(folder, "exp_axi.txt"), "w") as handle:
        for entry in sorted(result.axi, key=lambda entry: entry[1]):
            if entry[0] == "B":
                handle.write(f"B {entry[1]} {entry[2]}\n")
            else:
                handle.write(f"R {entry[1]} {entry[2]} {entry[3]:x}\n")


class ScenarioBuilder:
    """Writes the stimulus of one scenario. Register writes and reads each follow the one before, two
    cycles apart at the least, as the testbench presents them."""

    def __init__(self, stim):
        self.stim = stim
        self.wnext = 0
        self.rnext = 0

    def address(self, reg):
        return reg

    def note(self, text):
        self.stim.note(text)

    def time(self, cycle, ns, inc):
        self.stim.t(cycle, ns & ((1 << 64) - 1), inc)

    def ready(self, cycle, verdict=None, event=None):
        if verdict is not None:
            self.stim.vr(cycle, verdict)
        if event is not None:
            self.stim.er(cycle, event)

    def header(self, cycle, desc):
        self.stim.h(cycle, desc)

    def write(self, reg, data, at=0, strb=0xF):
        cycle = max(at, self.wnext)
        self.stim.w(cycle, self.address(reg), data, strb)
        self.wnext = cycle + 2
        return cycle

    def read(self, reg, at=0):
        cycle = max(at, self.rnext)
        self.stim.rd(cycle, self.address(reg))
        self.rnext = cycle + 2
        return cycle

    def reads(self, regs, at=0):
        cycle = None
        for reg in regs:
            cycle = self.read(reg, at)
        return cycle
