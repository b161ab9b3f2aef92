"""Test cases: memory image, host steps and expected results for the top-level testbench."""

from pathlib import Path

import numpy as np

import pgn_layout as lay
import pgn_model as model
from pgn_layout import ceil_div

MEMORY_BASE = 0x8000_0000_0000
CQ_FLAG_ANY = 2
ANY_CODE = 0x100


class Case:
    """One testbench run: memory, host steps and every expected result."""

    def __init__(self, name, seed, ring_sizes=(8, 8), cq_size=4):
        self.name = name
        self.seed = seed
        self.memory = model.Memory()
        self.block = model.Block(self.memory)
        self.next_addr = MEMORY_BASE
        self.steps = []
        self.jobs = []
        self.finals = []
        self.settings = {}
        self.ring_sizes = ring_sizes
        self.cq_size = cq_size
        self.ring_heads = [0, 0]
        self.ring_bases = [self.alloc(64 * size, align=4096) for size in ring_sizes]
        self.cq_base = self.alloc(16 * cq_size, align=4096)
        self.loaded = set()
        for addr in range(self.cq_base, self.cq_base + 16 * cq_size, 64):
            self.memory.write(addr, bytes(64))
        for base, size in zip(self.ring_bases, ring_sizes):
            self.memory.write(base, bytes(64 * size))
        self.job_ids = 0
        self.raw_lines = []
        self.initial = None
        self.held_reads = []
        self.held_writes = []

    # Memory

    def alloc(self, size, align=64):
        addr = (self.next_addr + align - 1) // align * align
        self.next_addr = addr + max(64, (size + 63) // 64 * 64)
        return addr

    def place(self, data, align=64, isolate=False):
        if isolate:
            align = 4096
        addr = self.alloc(len(data), align)
        padded = bytes(data) + bytes((-len(data)) % 64)
        self.memory.write(addr, padded)
        if isolate:
            self.next_addr = (self.next_addr + 4095) // 4096 * 4096
        return addr

    def reserve(self, size, align=64):
        """Space that the block writes, loaded with a fill pattern."""
        addr = self.alloc(size, align)
        self.memory.write(addr, b"\xa5" * ((size + 63) // 64 * 64))
        return addr

    def read_error(self, low, high, resp=lay.RESP_SLVERR):
        self.memory.read_errors.append((low, high, resp))

    def write_error(self, low, high, resp=lay.RESP_SLVERR):
        self.memory.write_errors.append((low, high, resp))

    def withhold(self, low, high):
        self.memory.withheld.append((low, high))

    def hold_reads(self, low, high, count=1, until=0):
        """Hold the first read bursts touching a range until a cycle, or for ever with 0."""
        self.held_reads.append((low, high, count, until))

    def hold_writes(self, low, high, count=1):
        """Never answer the first write bursts touching a range."""
        self.held_writes.append((low, high, count))

    # Job building

    def tables(self, node_tables, edge_tables, node_width, edge_row_words, groups,
               node_vocabs=None, edge_vocabs=None, node_attr_count=None, edge_attr_count=None,
               group_count=None, isolate_rows=()):
        """Place embedding tables and their configuration, returning its address."""
        row_bytes = 64 * ceil_div(node_width, 32)
        node_refs = []
        for attr, table in enumerate(node_tables):
            data = bytearray()
            for row in table:
                padded = np.zeros(row_bytes // 2, dtype=np.int64)
                padded[:len(row)] = row
                data += padded.astype("<i2").tobytes()
            node_refs.append((self.place(data, align=4096), len(table)))
        edge_refs = []
        for attr, table in enumerate(edge_tables):
            data = b"".join(np.asarray(row).astype("<i2").tobytes() for row in table)
            edge_refs.append((self.place(data, align=4096), len(table)))
        if node_vocabs is not None:
            node_refs = [(base, vocab) for (base, _), vocab in zip(node_refs, node_vocabs)]
        if edge_vocabs is not None:
            edge_refs = [(base, vocab) for (base, _), vocab in zip(edge_refs, edge_vocabs)]
        config = lay.encode_table_cfg(
            len(node_tables) if node_attr_count is None else node_attr_count,
            len(edge_tables) if edge_attr_count is None else edge_attr_count,
            len(groups) if group_count is None else group_count, node_width, edge_row_words,
            groups, node_refs, edge_refs)
        return self.place(config), node_refs, edge_refs

    def table_cfg(self, config_bytes):
        return self.place(config_bytes)

    def program(self, data):
        return self.place(data)

    def weights(self, layer_images):
        """Place layer images one after another, returning the base and tile offsets."""
        base = self.alloc(64, align=4096)
        self.next_addr = base
        offsets = []
        tile = 0
        for image in layer_images:
            offsets.append(tile)
            tile += ceil_div(len(image["data"]), 1024)
        data = bytearray(1024 * tile)
        for offset, image in zip(offsets, layer_images):
            data[1024 * offset:1024 * offset + len(image["data"])] = image["data"]
        placed = self.place(bytes(data), align=4096)
        assert placed == base
        return base, offsets

    def graph_arrays(self, graph, isolate=False):
        """Place a graph's arrays, returning its descriptor fields."""
        rowptr = self.place(np.asarray(graph.rowptr).astype("<u2").tobytes(), isolate=isolate)
        colidx = self.place(np.asarray(graph.colidx).astype("<u2").tobytes() or bytes(64),
                            isolate=isolate)
        node_attr = self.place(np.asarray(graph.node_codes[:, :16]).astype("<u2").tobytes(),
                               isolate=isolate)
        edge_codes = np.asarray(graph.edge_codes[:, :4]).astype("<u2").tobytes()
        edge_attr = self.place(edge_codes or bytes(64), isolate=isolate)
        fields = {
            "num_nodes": graph.nodes, "num_edges": graph.edges, "num_slots": graph.num_slots,
            "rowptr_addr": rowptr, "colidx_addr": colidx, "node_attr_addr": node_attr,
            "edge_attr_addr": edge_attr,
        }
        fields.update(graph.desc_override)
        return fields

    def job(self, program_addr, table_addr, weight_base, graphs, output_stride, generation=1,
            job_id=None, isolate=False, desc_override=None, out_rows=64, out_words=None):
        """Place a job's graphs, descriptors and result areas, returning its descriptor."""
        if job_id is None:
            self.job_ids += 1
            job_id = 0x100 + self.job_ids
        descs = []
        for graph in graphs:
            fields = self.graph_arrays(graph, isolate=isolate)
            descs.append(lay.encode_graph(**fields))
        desc_addr = self.place(b"".join(descs) or bytes(64), align=4096)
        count = len(graphs)
        output_base = self.reserve(max(output_stride * count, 64), align=4096)
        status_base = self.reserve(16 * max(count, 4), align=4096)
        fields = {
            "job_id": job_id, "generation": generation, "program_addr": program_addr,
            "table_cfg_addr": table_addr, "graph_desc_addr": desc_addr, "graph_count": count,
            "output_stride": output_stride, "output_base": output_base,
            "status_base": status_base, "weight_base": weight_base,
        }
        if desc_override:
            fields.update(desc_override)
        return fields

    # Host steps

    def submit(self, job_fields, ring=0, run_model=True):
        """Copy a job descriptor into a ring slot and model the job there."""
        data = lay.encode_job(**job_fields)
        staging = self.place(data)
        slot = self.ring_bases[ring] + 64 * self.ring_heads[ring]
        self.ring_heads[ring] = (self.ring_heads[ring] + 1) % self.ring_sizes[ring]
        self.memory.write(slot, data)
        self.steps.append(f"submit {ring} {staging:x}")
        if run_model:
            expect = self.block.run_job(slot)
            self.jobs.append(expect)
            return expect
        return None

    def reset(self):
        """Pull rst_n low for the case's reset_low edges (one unless set), then program the
        rings again from their first entries."""
        self.steps.append("reset")
        self.ring_heads = [0, 0]
        self.block.reset()

    def enable(self, value=1):
        self.steps.append(f"enable {value}")

    def wait(self, completions):
        self.steps.append(f"wait {completions}")

    def delay(self, cycles):
        self.steps.append(f"delay {cycles}")

    def reg_write(self, offset, value):
        self.steps.append(f"regw {offset:x} {value:x}")

    def reg_check(self, offset, value, mask=0xFFFFFFFF):
        """Host read of a register that must show a value under a mask."""
        self.steps.append(f"regr {offset:x} {value:x} {mask:x}")

    def watch(self, low, high):
        """A range whose first read the testbench notes, returning its number."""
        self.raw_lines.append(f"watch {low:x} {high:x}")
        return sum(line.startswith("watch ") for line in self.raw_lines) - 1

    def seen(self, watch):
        """Wait until a read of a watched range has been taken."""
        self.steps.append(f"seen {watch}")

    def snap(self, snapshot):
        """Read every performance counter into a numbered snapshot."""
        self.steps.append(f"snap {snapshot}")

    def poke(self, addr, data):
        """Host write to memory between jobs."""
        if self.initial is None:
            self.initial = {key: bytes(value) for key, value in self.memory.words.items()}
        for offset in range(0, len(data), 64):
            word = bytes(data[offset:offset + 64]).ljust(64, b"\0")
            self.memory.write(addr + offset, word)
            self.steps.append(f"poke {addr + offset:x} {word_hex(word)}")

    def final(self, offset, value, mask=0xFFFFFFFF):
        self.finals.append((offset, value, mask))

    # Output

    def write(self, folder):
        folder = Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        # The image is memory as it was before the host's first write
        image = dict(self.memory.words)
        if self.initial is not None:
            image.update(self.initial)
        with open(folder / "memory.txt", "w") as out:
            for addr in sorted(image):
                out.write(f"{addr:012x} {word_hex(image[addr])}\n")
        lines = []
        for key, value in self.settings.items():
            lines.append(f"set {key} {value}")
        lines.append(f"rings {self.ring_bases[0]:x} {self.ring_sizes[0]} "
                     f"{self.ring_bases[1]:x} {self.ring_sizes[1]} {self.cq_base:x} {self.cq_size}")
        for low, high, resp in self.memory.read_errors:
            lines.append(f"errr {low:x} {high:x} {resp}")
        for low, high, resp in self.memory.write_errors:
            lines.append(f"errw {low:x} {high:x} {resp}")
        for low, high in self.memory.withheld:
            lines.append(f"hold {low:x} {high:x}")
        for low, high, count, until in self.held_reads:
            lines.append(f"holdr {low:x} {high:x} {count} {until}")
        for low, high, count in self.held_writes:
            lines.append(f"holdw {low:x} {high:x} {count} 0")
        lines += self.raw_lines
        for expect in self.jobs:
            lines += job_lines(expect)
        for offset, value, mask in self.finals:
            lines.append(f"final {offset:x} {value:x} {mask:x}")
        lines += self.steps
        lines.append("end")
        with open(folder / "case.txt", "w") as out:
            out.write("\n".join(lines) + "\n")
        return self.summary()

    def summary(self):
        graphs = sum(len(job.graphs) for job in self.jobs)
        words = sum(len(graph.words) for job in self.jobs for graph in job.graphs)
        return (f"{self.name}: {len(self.jobs)} jobs, {graphs} graphs, {words} output words, "
                f"{len(self.memory.words)} memory words")


def word_hex(data):
    return bytes(reversed(bytes(data))).hex()


def job_lines(expect):
    optional = -1 if expect.max_optional_faults is None else expect.max_optional_faults
    lines = [f"job {expect.job_id:x} {expect.code:x} {int(expect.records)} {len(expect.graphs)} "
             f"{optional}"]
    for graph in expect.graphs:
        lines.append(f"graph {graph.index:x} {graph.status_addr:x} {graph.out_low:x} "
                     f"{graph.out_high:x} {len(graph.outcomes)}")
        lines.append(f"desc {graph.desc_addr:x}")
        for outcome in graph.outcomes:
            flag = CQ_FLAG_ANY if outcome.flag is None else int(outcome.flag)
            lines.append(f"alt {outcome.code:x} {flag} {int(outcome.writes)}")
        for addr in sorted(graph.words):
            lines.append(f"word {addr:x} {word_hex(graph.words[addr])}")
    for entry in expect.log:
        code = ANY_CODE if entry.code is None else entry.code
        sources = sum(1 << source for source in entry.sources)
        required = 2 if entry.extra else int(entry.required)
        lines.append(f"log {entry.graph:x} {code:x} {sources:x} {_signed(entry.detail)} "
                     f"{required}")
        lines += [f"logor {_signed(detail)}" for detail in entry.alternatives]
    return lines


def _signed(detail):
    """A detail as a signed 64-bit number, because a mask with its top bit set would
    overflow the testbench's signed read. None is -1, any detail, and a negative value
    stays a marker."""
    if detail is None:
        return -1
    if detail < 0:
        return detail
    return detail - ((detail >> 63) << 64)
