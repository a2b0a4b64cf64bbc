import heapq
from dataclasses import dataclass, replace

from syn_params import (
    M32, FIN, SYN, RST, ACK, PSH, ACT_PASS, ACT_DROP, ACT_SYNACK, ACT_OPEN, ACT_ESTABLISH, ACT_FORWARD, ACT_RESET,
    make_desc, unpack_verdict,
)

WINDOW_CHECK = 1 << 20
RST_WINDOW = 0xFFFF


@dataclass
class Packet:
    src: int
    dst: int
    src_port: int
    dst_port: int
    flags: int
    seq: int = 0
    ack: int = 0
    length: int = 0
    ipv4: bool = True
    mss: int = None
    wscale: int = None
    sack_ok: bool = False
    sack: tuple = ()
    # where the payload belongs in its own stream, for the receiver's check
    offset: int = None
    connection: object = None
    ingress_port: int = 0
    outside: bool = True
    protocol: int = 6
    tcp_present: bool = True

    def desc(self, junk=0):
        return make_desc(self.src, self.dst, self.ipv4, self.src_port, self.dst_port, self.flags, self.seq, self.ack,
                         self.ingress_port, self.protocol, self.tcp_present,
                         self.mss if self.flags & SYN else None, self.wscale if self.flags & SYN else None,
                         self.sack_ok and bool(self.flags & SYN), junk=junk)


def edit(verdict_word, packet):
    """The packet editor: what the verdict's action makes of the packet. Returns (toward_inside, packet)
    pairs; a packet toward the inside goes to the servers' side."""
    verdict = unpack_verdict(verdict_word)
    action = verdict["action"]
    value = verdict["value"]
    inbound = not verdict["outbound"]
    if action == ACT_DROP:
        return []
    if action == ACT_PASS:
        return [(packet.outside, packet)]
    if action == ACT_SYNACK:
        answer = Packet(packet.dst, packet.src, packet.dst_port, packet.src_port, SYN | ACK, value,
                        (packet.seq + 1) & M32, 0, packet.ipv4, verdict["mss"],
                        None if verdict["wscale"] == 15 else verdict["wscale"], bool(verdict["sack"]),
                        connection=packet.connection)
        return [(False, answer)]
    if action == ACT_OPEN:
        syn = Packet(packet.src, packet.dst, packet.src_port, packet.dst_port, SYN, (packet.seq - 1) & M32, 0, 0,
                     packet.ipv4, verdict["mss"], None if verdict["wscale"] == 15 else verdict["wscale"],
                     bool(verdict["sack"]), connection=packet.connection)
        return [(True, syn)]
    if action == ACT_ESTABLISH:
        to_server = Packet(packet.dst, packet.src, packet.dst_port, packet.src_port, ACK, packet.ack,
                           (packet.seq + 1) & M32, 0, packet.ipv4, connection=packet.connection)
        update = Packet(packet.src, packet.dst, packet.src_port, packet.dst_port, ACK,
                        (packet.seq + 1 - value) & M32, packet.ack, 0, packet.ipv4, connection=packet.connection)
        return [(True, to_server), (False, update)]
    if action == ACT_FORWARD:
        if inbound:
            sack = tuple(((left + value) & M32, (right + value) & M32) for left, right in packet.sack)
            return [(True, replace(packet, ack=(packet.ack + value) & M32, sack=sack))]
        return [(False, replace(packet, seq=(packet.seq - value) & M32))]
    if action == ACT_RESET:
        return [(False, replace(packet, seq=value, ack=0, flags=RST, length=0))]
    raise ValueError(f"unknown action {action}")


class Endpoint:
    """One side of a TCP connection, with go-back-N retransmission and checks of every number it
    receives."""

    def __init__(self, name, connection, addr, port, peer_addr, peer_port, isn, data, mss=1460, rto=300,
                 retries=12, window=32):
        self.name = name
        self.connection = connection
        self.addr = addr
        self.port = port
        self.peer_addr = peer_addr
        self.peer_port = peer_port
        self.iss = isn & M32
        self.to_send = data
        self.mss = mss
        self.rto = rto
        self.base_rto = rto
        self.window = window
        self.retries = retries
        self.state = "CLOSED"
        self.snd_una = self.iss
        self.snd_nxt = self.iss
        self.irs = None
        self.rcv_nxt = None
        self.received = 0
        self.fin_sent = False
        self.fin_received = False
        self.fin_acked = False
        self.wait_for_peer = False
        self.timer = None
        self.tries = 0
        self.errors = []
        self.reset_seen = False
        self.refuse = False
        self.abort_after = None
        self.aborted = False

    def error(self, text):
        self.errors.append(f"{self.connection.name} {self.name}: {text}")

    def packet(self, flags, seq, ack=0, length=0, offset=None):
        conn = self.connection
        return Packet(self.addr, self.peer_addr, self.port, self.peer_port, flags, seq & M32, ack & M32, length,
                      conn.ipv4, offset=offset, connection=conn)

    def seq_offset(self, number):
        return (number - self.iss) & M32

    # sending

    def arm(self, now):
        self.timer = now + self.rto

    def output(self, now):
        """Segments to send now: new data and FIN within what the peer has shown it is ready for."""
        out = []
        if self.state != "ESTABLISHED" or self.wait_for_peer:
            return out
        sent = self.seq_offset(self.snd_nxt) - 1
        while sent < self.to_send and ((self.snd_nxt - self.snd_una) & M32) < self.window * self.mss:
            length = min(self.mss, self.to_send - sent)
            out.append(self.packet(ACK | PSH, self.snd_nxt, self.rcv_nxt, length, sent))
            self.snd_nxt = (self.snd_nxt + length) & M32
            sent += length
        if sent >= self.to_send and not self.fin_sent and self.snd_una == self.snd_nxt:
            out.append(self.packet(FIN | ACK, self.snd_nxt, self.rcv_nxt))
            self.snd_nxt = (self.snd_nxt + 1) & M32
            self.fin_sent = True
        if out and self.timer is None:
            self.arm(now)
        return out

    def retransmit(self, now):
        if self.timer is None or now < self.timer:
            return []
        self.tries += 1
        if self.tries > self.retries:
            self.timer = None
            self.error(f"gave up after {self.retries} retransmissions in state {self.state}")
            self.state = "FAILED"
            return []
        # back off, so a queue longer than the timeout does not turn into a storm of resends
        self.rto = min(2 * self.rto, 16 * self.base_rto)
        self.arm(now)
        self.wait_for_peer = False
        if self.state == "SYN_SENT":
            return [self.syn()]
        if self.state == "SYN_RCVD":
            return [self.synack()]
        # go back to the oldest unacknowledged byte
        self.snd_nxt = self.snd_una
        if self.fin_sent and self.seq_offset(self.snd_una) == self.to_send + 1:
            self.snd_nxt = (self.snd_nxt + 1) & M32
            return [self.packet(FIN | ACK, self.snd_una, self.rcv_nxt)]
        self.fin_sent = False
        return self.output(now)

    def syn(self):
        packet = self.packet(SYN, self.iss)
        conn = self.connection
        packet.mss = conn.client_mss
        packet.wscale = conn.client_wscale
        packet.sack_ok = conn.client_sack
        return packet

    def synack(self):
        return self.packet(SYN | ACK, self.iss, self.rcv_nxt)

    def connect(self, now):
        self.state = "SYN_SENT"
        self.snd_nxt = (self.iss + 1) & M32
        self.arm(now)
        return [self.syn()]

    def listen(self):
        self.state = "LISTEN"

    # receiving

    def acceptable_ack(self, ack):
        """An acknowledgement of data not yet sent, or far behind, is an error. An old one is ignored."""
        return ((ack - self.snd_una + WINDOW_CHECK) & M32) <= ((self.snd_nxt - self.snd_una) & M32) + WINDOW_CHECK

    def receive(self, packet, now):
        flags = packet.flags
        out = []
        if self.state in ("CLOSED", "FAILED"):
            return out
        if flags & RST:
            if self.state == "LISTEN":
                return out
            # an RST outside the window is ignored, as a spoofed one would be
            if self.rcv_nxt is not None and ((packet.seq - self.rcv_nxt) & M32) > RST_WINDOW:
                return out
            self.reset_seen = True
            self.state = "CLOSED"
            self.timer = None
            return out

        if self.state == "LISTEN":
            if flags & SYN and not flags & ACK and self.refuse:
                self.state = "CLOSED"
                out.append(self.packet(RST | ACK, 0, packet.seq + 1))
                return out
            if flags & SYN and not flags & ACK:
                self.irs = packet.seq
                self.rcv_nxt = (packet.seq + 1) & M32
                self.state = "SYN_RCVD"
                self.snd_nxt = (self.iss + 1) & M32
                self.connection.server_syn_options = (packet.mss, packet.wscale, packet.sack_ok)
                self.arm(now)
                out.append(self.synack())
            return out

        if self.state == "SYN_RCVD" and flags & SYN and not flags & ACK:
            if packet.seq != self.irs:
                self.error(f"second SYN with sequence number {packet.seq:#x}, first was {self.irs:#x}")
            else:
                out.append(self.synack())
            return out

        if self.state == "SYN_SENT":
            if flags & SYN and flags & ACK:
                if packet.ack != (self.iss + 1) & M32:
                    self.error(f"SYN-ACK acknowledges {packet.ack:#x}, expected {(self.iss + 1) & M32:#x}")
                    return out
                self.irs = packet.seq
                self.rcv_nxt = (packet.seq + 1) & M32
                self.snd_una = (self.iss + 1) & M32
                self.state = "ESTABLISHED"
                self.connection.client_synack_options = (packet.mss, packet.wscale, packet.sack_ok)
                self.timer = None
                self.tries = 0
                out.append(self.packet(ACK, self.snd_nxt, self.rcv_nxt))
                if self.wait_for_peer:
                    self.arm(now)
                out += self.output(now)
            return out

        if flags & SYN:
            # a repeated SYN-ACK after the handshake, answered with an ACK
            if flags & ACK and packet.seq == self.irs:
                out.append(self.packet(ACK, self.snd_nxt, self.rcv_nxt))
            return out

        # synchronized states: every number must be close to what this end expects
        if ((packet.seq - self.rcv_nxt + WINDOW_CHECK) & M32) > 2 * WINDOW_CHECK:
            self.error(f"sequence number {packet.seq:#x}, expected near {self.rcv_nxt:#x}")
            return out
        if flags & ACK:
            if not self.acceptable_ack(packet.ack):
                self.error(f"acknowledgement {packet.ack:#x} outside {self.snd_una:#x} to {self.snd_nxt:#x}")
                return out
            if self.state == "SYN_RCVD":
                if packet.ack == (self.iss + 1) & M32:
                    self.state = "ESTABLISHED"
                    self.snd_una = packet.ack
                    self.timer = None
                    self.tries = 0
            elif 0 < ((packet.ack - self.snd_una) & M32) <= ((self.snd_nxt - self.snd_una) & M32):
                self.snd_una = packet.ack
                self.tries = 0
                self.rto = self.base_rto
                self.timer = None if self.snd_una == self.snd_nxt else now + self.rto
            if self.fin_sent and self.snd_una == self.snd_nxt:
                self.fin_acked = True
            self.wait_for_peer = False

        if packet.length:
            if packet.seq == self.rcv_nxt:
                expected = (packet.seq - self.irs - 1) & M32
                if packet.offset != expected:
                    self.error(f"payload of offset {packet.offset} arrived at stream offset {expected}")
                    return out
                self.received += packet.length
                self.rcv_nxt = (self.rcv_nxt + packet.length) & M32
            out.append(self.packet(ACK, self.snd_nxt, self.rcv_nxt))
        if flags & FIN:
            if packet.seq == self.rcv_nxt:
                if not self.fin_received:
                    self.fin_received = True
                    self.rcv_nxt = (self.rcv_nxt + 1) & M32
            if not packet.length:
                out.append(self.packet(ACK, self.snd_nxt, self.rcv_nxt))
        if self.abort_after is not None and self.received >= self.abort_after and not self.aborted:
            self.aborted = True
            self.state = "CLOSED"
            self.timer = None
            return [self.packet(RST, self.snd_nxt)]
        out += self.output(now)
        self.update_state()
        return out

    def update_state(self):
        if self.fin_received and self.fin_acked:
            self.state = "CLOSED"
            self.timer = None



@dataclass
class Connection:
    name: str
    client_addr: int
    server_addr: int
    client_port: int
    server_port: int
    ipv4: bool = True
    client_mss: int = 1460
    client_wscale: int = 7
    client_sack: bool = True
    request: int = 3000
    response: int = 5000
    start: int = 0
    expect: str = "complete"
    client: Endpoint = None
    server: Endpoint = None
    client_synack_options: tuple = None
    server_syn_options: tuple = None

    def errors(self):
        return self.client.errors + self.server.errors

    def check(self):
        """Errors of the end-to-end checks for the expected outcome."""
        errors = self.errors()
        client, server = self.client, self.server
        if self.expect == "complete":
            if client.received != self.response:
                errors.append(f"{self.name}: client received {client.received} of {self.response} bytes")
            if server.received != self.request:
                errors.append(f"{self.name}: server received {server.received} of {self.request} bytes")
            if not (client.fin_received and server.fin_received):
                errors.append(f"{self.name}: not closed (client {client.state}, server {server.state})")
        elif self.expect == "reset":
            if not (client.reset_seen or server.reset_seen):
                errors.append(f"{self.name}: expected a reset, client {client.state}, server {server.state}")
        return errors


class Network:
    """Runs endpoint pairs closed-loop through the model and the editor. Called by the model at the
    start of every cycle."""

    def __init__(self, stim, rng, client_port=300, server_port=4, delay=(4, 12), junk=False):
        self.stim = stim
        self.rng = rng
        self.client_ingress = client_port
        self.server_ingress = server_port
        self.delay = delay
        self.junk = junk
        self.connections = []
        self.events = []
        self.sequence = 0
        self.sent = []
        self.verdicts_seen = 0
        self.extra = []
        self.pending_starts = []
        self.drop_toward = []
        self.path_time = {}
        self.triggers = []
        self.filler = []
        self.filler_from = 0

    def add(self, conn, rto=300):
        conn.client = Endpoint("client", conn, conn.client_addr, conn.client_port, conn.server_addr,
                               conn.server_port, self.rng.getrandbits(32), conn.request, rto=rto)
        conn.server = Endpoint("server", conn, conn.server_addr, conn.server_port, conn.client_addr,
                               conn.client_port, self.rng.getrandbits(32), conn.response, rto=rto)
        conn.server.listen()
        self.connections.append(conn)
        heapq.heappush(self.events, (conn.start, self.next_sequence(), "start", conn))
        return conn

    def adopt(self, conn, client_isn, server_isn=None, server_state="LISTEN", rto=300):
        """A connection whose first packets are scripted: the client has sent its SYN with client_isn, and
        the server, when given an ISN, has answered the proxy's SYN."""
        conn.client = Endpoint("client", conn, conn.client_addr, conn.client_port, conn.server_addr,
                               conn.server_port, client_isn, conn.request, rto=rto)
        conn.client.state = "SYN_SENT"
        conn.client.snd_nxt = (client_isn + 1) & M32
        conn.server = Endpoint("server", conn, conn.server_addr, conn.server_port, conn.client_addr,
                               conn.client_port, server_isn if server_isn is not None else self.rng.getrandbits(32),
                               conn.response, rto=rto)
        conn.server.listen()
        if server_state == "SYN_RCVD":
            server = conn.server
            server.state = "SYN_RCVD"
            server.irs = client_isn
            server.rcv_nxt = (client_isn + 1) & M32
            server.snd_nxt = (server.iss + 1) & M32
        self.connections.append(conn)
        return conn

    def fill(self, cycle, packets):
        """Headers that take every cycle from the given one on in which nothing else waits for the
        proxy, such as a flood."""
        self.filler_from = cycle
        self.filler = list(reversed(packets))

    def inject(self, cycle, packet, inside=False):
        """A packet that no endpoint sends, such as a spoofed header."""
        heapq.heappush(self.events, (cycle, self.next_sequence(), "raw", (packet, inside)))

    def path_delay(self, cycle, conn, inside, leg):
        """Delivery cycle on one path, which keeps its packets in order."""
        path = (id(conn), inside, leg)
        when = max(cycle + self.rng.randint(*self.delay), self.path_time.get(path, 0))
        self.path_time[path] = when
        return when

    def next_sequence(self):
        self.sequence += 1
        return self.sequence

    def to_proxy(self, cycle, packets, inside):
        for packet in packets:
            packet.ingress_port = self.server_ingress if inside else self.client_ingress
            packet.outside = not inside
            heapq.heappush(self.events, (cycle, self.next_sequence(), "proxy", packet))

    def deliver(self, cycle, toward_inside, packet):
        for rule in self.drop_toward:
            if rule(cycle, toward_inside, packet):
                return
        conn = packet.connection
        if conn is None or conn not in self.connections:
            return
        endpoint = conn.server if toward_inside else conn.client
        if packet.dst != endpoint.addr or packet.dst_port != endpoint.port:
            endpoint.error(f"packet for {packet.dst:#x}:{packet.dst_port} delivered to this end")
            return
        replies = endpoint.receive(packet, cycle)
        self.to_proxy(self.path_delay(cycle, conn, toward_inside, "in"), replies, toward_inside)

    def when(self, condition, action):
        """Runs action(model, cycle) once, in the first cycle in which condition() holds."""
        self.triggers.append((condition, action))

    def __call__(self, model, cycle):
        for trigger in list(self.triggers):
            if trigger[0]():
                self.triggers.remove(trigger)
                trigger[1](model, cycle)

        # verdicts of the previous cycle go through the editor
        items = model.res.verdict_items
        while self.verdicts_seen < len(items):
            _, item = items[self.verdicts_seen]
            packet = self.sent[self.verdicts_seen]
            self.verdicts_seen += 1
            for toward_inside, edited in edit(item.verdict, packet):
                when = self.path_delay(cycle, edited.connection, toward_inside, "out")
                heapq.heappush(self.events, (when, self.next_sequence(), "deliver", (toward_inside, edited)))

        # due events
        while self.events and self.events[0][0] <= cycle:
            _, _, kind, payload = heapq.heappop(self.events)
            if kind == "start":
                self.to_proxy(cycle, payload.client.connect(cycle), False)
            elif kind == "raw":
                packet, inside = payload
                self.to_proxy(cycle, [packet], inside)
            elif kind == "deliver":
                self.deliver(cycle, *payload)
            elif kind == "proxy":
                self.present(model, cycle, payload)
        if self.filler and cycle >= self.filler_from and not model.desc_q:
            packet = self.filler.pop()
            packet.ingress_port = self.client_ingress
            packet.outside = True
            self.present(model, cycle, packet)

        # retransmission timers, every few cycles
        if cycle % 8 == 0:
            for conn in self.connections:
                for endpoint, inside in ((conn.client, False), (conn.server, True)):
                    if endpoint.timer is not None and cycle >= endpoint.timer:
                        self.to_proxy(self.path_delay(cycle, conn, inside, "in"), endpoint.retransmit(cycle), inside)

    def present(self, model, cycle, packet):
        junk = self.rng.getrandbits(128) if self.junk else 0
        model.add_line(("H", cycle, packet.desc(junk)))
        self.stim.h(cycle, packet.desc(junk))
        self.sent.append(packet)

    # The editor's answers to packets of no connection reach no endpoint. Waiting for them would run the
    # closed loop past the end of a run of the written stimulus, whose scan records would then differ.
    def busy(self):
        if self.triggers or self.filler or any(kind != "deliver" or payload[1].connection is not None
                                               for _, _, kind, payload in self.events):
            return True
        return any(endpoint.timer is not None for conn in self.connections for endpoint in (conn.client, conn.server))

    def check(self):
        errors = []
        for conn in self.connections:
            errors += conn.check()
        return errors
