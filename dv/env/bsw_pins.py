"""Cycle sampler for the flattened top-level ports"""

from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_component

from .bsw_config import CONTEXT_FIELDS, FENCE_FIELDS, REQUEST_FIELDS, RESPONSE_FIELDS


def read_int(handle):
    value = handle.value
    try:
        return value.to_unsigned()
    except AttributeError:
        return int(value)


class VectorGroup:
    """The per-port fields of one port group, packed as the top flattens them."""

    def __init__(self, dut, prefix, fields, count):
        self.count = count
        self.fields = [(name, width, (1 << width) - 1, getattr(dut, f"{prefix}_{name}")) for name, width in fields]
        self.names = [name for name, _, _, _ in self.fields]
        self.written = [None] * len(self.fields)

    def drive(self, rows):
        """Write one tuple of field values per port, skipping unchanged vectors."""
        for index, (_, width, mask, handle) in enumerate(self.fields):
            packed = 0
            for port in range(self.count - 1, -1, -1):
                packed = (packed << width) | (rows[port][index] & mask)
            if packed != self.written[index]:
                handle.value = packed
                self.written[index] = packed

    def sample(self, ports):
        """Return a dict of field values for each listed port."""
        raw = [read_int(handle) for _, _, _, handle in self.fields]
        result = {}
        for port in ports:
            result[port] = {
                name: (raw[index] >> (port * width)) & mask
                for index, (name, width, mask, _) in enumerate(self.fields)
            }
        return result


class BitVector:
    """A one-bit-per-port control vector."""

    def __init__(self, handle):
        self.handle = handle
        self.written = None

    def drive(self, value):
        if value != self.written:
            self.handle.value = value
            self.written = value

    def sample(self):
        return read_int(self.handle)


def bits(value, count):
    return [port for port in range(count) if (value >> port) & 1]


class TopPins(uvm_component):
    """Samples every port group once per clock edge and calls the agents."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.cfg = ConfigDB().get(self, "", "cfg")
        self.edge = 0
        self.in_reset = True
        self.cores = []
        self.harts = []
        self.slices = []
        self.edge_hooks = []
        self.reset_listeners = []
        dut, cfg = self.dut, self.cfg

        self.treq_valid = BitVector(dut.treq_valid)
        self.treq_ready = BitVector(dut.treq_ready)
        self.treq = VectorGroup(dut, "treq", REQUEST_FIELDS, cfg.num_l1)
        self.idle_row = (0,) * len(REQUEST_FIELDS)
        self.trsp_valid = BitVector(dut.trsp_valid)
        self.trsp_ready = BitVector(dut.trsp_ready)
        self.trsp = VectorGroup(dut, "trsp", RESPONSE_FIELDS, cfg.num_l1)

        self.ctx_valid = BitVector(dut.ctx_valid)
        self.ctx_ready = BitVector(dut.ctx_ready)
        self.ctx = VectorGroup(dut, "ctx", CONTEXT_FIELDS, cfg.num_harts)
        self.fence_valid = BitVector(dut.fence_valid)
        self.fence_ready = BitVector(dut.fence_ready)
        self.fence_done = BitVector(dut.fence_done)
        self.fence = VectorGroup(dut, "fence", FENCE_FIELDS, cfg.num_harts)

        self.pmp_req_valid = BitVector(dut.pmp_req_valid)
        self.pmp_req_ready = BitVector(dut.pmp_req_ready)
        self.pmp_req_pa = dut.pmp_req_pa
        self.pmp_req_write = dut.pmp_req_write
        self.pmp_rsp_valid = BitVector(dut.pmp_rsp_valid)
        self.pmp_rsp_deny = BitVector(dut.pmp_rsp_deny)

        self.errors = []
        self.reset_edges = []
        self.context_edge = {}
        self.request_valid = 0
        self.response_ready = 0
        self.context_valid = 0
        self.fence_valid_driven = 0
        self.pmp_ready = 0

    def error(self, text):
        self.errors.append(f"edge {self.edge}: {text}")
        self.logger.error(text)

    def drive_all(self):
        # core ports
        rows = []
        valid = 0
        ready = 0
        for port, core in enumerate(self.cores):
            core.driver.edge = self.edge
            item, rsp_ready = core.driver.next_drive(self.in_reset)
            if item is not None:
                valid |= 1 << port
                rows.append(item.request_row())
            else:
                rows.append(self.idle_row)
            if rsp_ready:
                ready |= 1 << port
        self.treq.drive(rows)
        self.treq_valid.drive(valid)
        self.trsp_ready.drive(ready)
        self.request_valid = valid
        self.response_ready = ready

        # context and fence ports
        ctx_rows = []
        fence_rows = []
        ctx_valid = 0
        fence_valid = 0
        for hart, agent in enumerate(self.harts):
            ctx_item, fence_item = agent.driver.next_drive(self.in_reset)
            if fence_item is not None and fence_item.present_edge is None and not self.in_reset:
                fence_item.present_edge = self.edge + 1
            ctx_rows.append(ctx_item.row() if ctx_item else (0, 0))
            fence_rows.append(fence_item.row() if fence_item else (0, 0, 0, 0, 0, 0, 0))
            if ctx_item:
                ctx_valid |= 1 << hart
            if fence_item:
                fence_valid |= 1 << hart
        self.ctx.drive(ctx_rows)
        self.ctx_valid.drive(ctx_valid)
        self.fence.drive(fence_rows)
        self.fence_valid.drive(fence_valid)
        self.context_valid = ctx_valid
        self.fence_valid_driven = fence_valid

        # PMA/PMP responder
        pmp_ready = 0
        rsp_valid = 0
        rsp_deny = 0
        for index, slice_agent in enumerate(self.slices):
            ready_bit, valid_bit, deny_bit = slice_agent.pmp.next_drive(self.in_reset)
            pmp_ready |= ready_bit << index
            rsp_valid |= valid_bit << index
            rsp_deny |= deny_bit << index
        self.pmp_req_ready.drive(pmp_ready)
        self.pmp_rsp_valid.drive(rsp_valid)
        self.pmp_rsp_deny.drive(rsp_deny)
        self.pmp_ready = pmp_ready

    def sample_reset(self):
        """Check that no port takes a transfer while reset is asserted."""
        taken = self.treq_ready.sample() & self.request_valid
        taken |= self.ctx_ready.sample() & self.context_valid
        taken |= self.fence_ready.sample() & self.fence_valid_driven
        if taken:
            self.error(f"a port accepted a transfer during reset (mask {taken:#x})")
        if self.pmp_req_valid.sample() & self.pmp_ready:
            self.error("a PMA/PMP request was issued during reset")

    def sample_ports(self):
        cfg = self.cfg
        edge = self.edge

        # context writes and fences first, so requests of this edge see the older context
        ctx_taken = self.ctx_ready.sample() & self.context_valid
        if ctx_taken:
            rows = self.ctx.sample(bits(ctx_taken, cfg.num_harts))
            for hart, row in rows.items():
                self.harts[hart].monitor.context_written(edge, row)
        fence_taken = self.fence_ready.sample() & self.fence_valid_driven
        done = self.fence_done.sample()
        if fence_taken:
            rows = self.fence.sample(bits(fence_taken, cfg.num_harts))
            for hart, row in rows.items():
                self.harts[hart].monitor.fence_accepted(edge, row)
        for hart in bits(done, cfg.num_harts):
            self.harts[hart].monitor.fence_done(edge)
        for hart in bits(ctx_taken, cfg.num_harts):
            self.harts[hart].driver.context_accepted(edge)
            self.context_edge[hart] = edge
        for hart in bits(fence_taken, cfg.num_harts):
            self.harts[hart].driver.fence_accepted(edge)

        # translation requests and responses
        req_taken = self.treq_ready.sample() & self.request_valid
        if req_taken:
            rows = self.treq.sample(bits(req_taken, cfg.num_l1))
            for port, row in rows.items():
                if self.context_edge.get(port // 2) == edge - 1:
                    self.error(f"port {port} accepted a request in the cycle after a context write")
                self.cores[port].monitor.request_accepted(edge, row)
                self.cores[port].driver.request_accepted(edge)
        rsp_valid = self.trsp_valid.sample()
        if rsp_valid:
            ports = bits(rsp_valid, cfg.num_l1)
            rows = self.trsp.sample(ports)
            for port in ports:
                taken = (self.response_ready >> port) & 1
                self.cores[port].monitor.response_seen(edge, rows[port], taken)
                self.cores[port].driver.response_seen(edge, rows[port], taken)

        # PMA/PMP requests
        pmp_valid = self.pmp_req_valid.sample()
        pmp_taken = pmp_valid & self.pmp_ready
        if pmp_taken:
            pa_all = read_int(self.pmp_req_pa)
            write_all = read_int(self.pmp_req_write)
            for index in bits(pmp_taken, cfg.num_slices):
                pa = (pa_all >> (56 * index)) & ((1 << 56) - 1)
                self.slices[index].pmp.request(edge, pa, (write_all >> index) & 1)

    async def run_phase(self):
        clk = self.dut.clk
        rst_n = self.dut.rst_n
        self.drive_all()
        while True:
            await RisingEdge(clk)
            self.edge += 1
            if not read_int(rst_n):
                self.sample_reset()
                if not self.in_reset:
                    self.logger.info(f"reset asserted at edge {self.edge}")
                    self.reset_edges.append(self.edge)
                    for agent in self.cores + self.harts + self.slices + self.reset_listeners:
                        agent.on_reset(self.edge)
                self.in_reset = True
            else:
                if self.in_reset:
                    self.logger.info(f"reset released before edge {self.edge}")
                self.in_reset = False
                self.sample_ports()
                for slice_agent in self.slices:
                    slice_agent.memory.tick(self.edge)
            for hook in self.edge_hooks:
                hook(self.edge)
            self.drive_all()
