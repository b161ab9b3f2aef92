"""Top-level case of table ops on lane-uniform operands beside 16-lane ones."""

import numpy as np

import gcn_setup
import pgn_asm as asm
import pgn_gcn as gcn
import pgn_layout as lay
from cases_program import MAX_WIDTH, REGIONS, RandomProgram
from gen_case import case, finish, new_case

TABLE_OPS = ["EXP", "LOG", "SQRT", "RECIP"]

# Widest pass, three chunks, since a 16-lane table op takes 16 cycles an item
WIDTH = 48

# Passes that have a table op on a lane-uniform operand, and passes that have none
UNIFORM_KINDS = ["uniform", "uniform", "uniform_std", "uniform_gemm", "uniform_bypass",
                 "uniform_decoy", "uniform_update", "uniform_both"]
OTHER_KINDS = ["plain", "lanes", "lanes_std", "decoy", "lanes_bypass", "gemm"]


class UniformProgram(RandomProgram):
    """A random program whose passes alternate between having a lane-uniform table op and
    not.

    Each pass reads the region that the pass before it wrote, so that every pass can
    reach the output. Message sequences take their lane-uniform values from SSC, DSC, ZERO,
    temporaries not yet written, BCAST and ops of such values only. Decoys look like
    them but mix in a value of 16 lanes before their table op.
    """

    def __init__(self, rng, node_width):
        super().__init__(rng, node_width)
        self.bypassing = False

    def _pick(self, choices):
        return choices[int(self.rng.integers(len(choices)))]

    def _lane(self):
        return int(self.rng.integers(16))

    def _pieces(self, kind):
        """Operands of 16 lanes, leaving out AGG in a bypass update, where it is zero."""
        if kind == "msg":
            return ["SRC", "DST", "EDGE"]
        return ["DST"] if self.bypassing else ["AGG", "DST"]

    # Lane-uniform values

    def _uniform_source(self, kind, temp):
        """Lines that leave a lane-uniform value in temp."""
        pieces = self._pieces(kind)
        scalars = ["SSC", "DSC"]
        draw = self.rng.random()
        if draw < 0.45:
            return [f"BCAST {temp}, {self._pick(pieces)}, ZERO, {self._lane()}"]
        if draw < 0.65:
            return [f"ADD {temp}, {self._pick(scalars)}, ZERO, {int(self.rng.integers(4))}"]
        if draw < 0.8:
            return [f"SUB {temp}, {self._pick(scalars)}, {self._pick(scalars)}, "
                    f"{int(self.rng.integers(4))}"]
        if draw < 0.9:
            return [f"BCAST {temp}, {self._pick(pieces)}, ZERO, {self._lane()}",
                    f"ADD {temp}, {temp}, {self._pick(scalars)}, {int(self.rng.integers(4))}"]
        # Leave temp unwritten, so that it holds zero
        return []

    def _shape(self, function, temp, kind="msg"):
        """Ops that keep temp inside the function's domain and range most of the time.

        They add s0, which is at least 2,048 (8.0 in Q7.8), and clamp to s3 in a message
        sequence, where the destination has at least one edge, or to s1 in an update.
        """
        if self.rng.random() < 0.1:
            return []
        if function == "EXP":
            lines = [f"SHR {temp}, {temp}, {int(self.rng.integers(2, 5))}"]
            if self.rng.random() < 0.4:
                lines.append(f"MIN {temp}, {temp}, ZERO")
            return lines
        lines = [f"ADD {temp}, {temp}, DSC, 0"]
        if function == "LOG":
            lines.append(f"MAX {temp}, {temp}, DSC, {3 if kind == 'msg' else 1}")
        elif function == "SQRT":
            lines.append(f"RELU {temp}, {temp}")
        return lines

    def _uniform_table(self, kind, temp):
        """Lines that end with a table op on a lane-uniform value in temp."""
        function = self._pick(TABLE_OPS)
        if self.rng.random() < 0.2:
            # Read a scalar value straight
            return [f"{function} {temp}, {self._pick(['SSC', 'DSC'])}, ZERO, "
                    f"{int(self.rng.integers(4))}"]
        return self._uniform_source(kind, temp) + self._shape(function, temp, kind) + \
            [f"{function} {temp}, {temp}"]

    def _decoy_table(self, kind, temp):
        """A table op on a value that starts uniform and then takes 16 lanes."""
        function = self._pick(TABLE_OPS)
        pieces = ["SRC", "EDGE"] if kind == "msg" else self._pieces(kind)
        start = f"BCAST {temp}, {self._pick(pieces)}, ZERO, {self._lane()}"
        mix = self._pick([
            f"ADD {temp}, {temp}, C{int(self.rng.integers(4))}",
            f"MAX {temp}, {temp}, {self._pick(pieces)}",
            f"LRELU {temp}, {temp}, C{int(self.rng.integers(4))}, 10",
            f"SUB {temp}, {self._pick(pieces)}, {temp}",
        ])
        return [start, mix] + self._shape(function, temp, kind)[-1:] + \
            [f"{function} {temp}, {temp}"]

    def _lanes_table(self, kind, temp):
        """A table op on a value of 16 lanes."""
        function = self._pick(TABLE_OPS)
        piece = self._pick(self._pieces(kind))
        if self.rng.random() < 0.15:
            return [f"{function} {temp}, {piece}"]
        return [f"SHR {temp}, {piece}, {int(self.rng.integers(1, 5))}"] + \
            self._shape(function, temp, kind) + [f"{function} {temp}, {temp}"]

    # Sequences

    def _combine(self, kind, temps):
        """Lines that fold each temporary into T0, starting from the message or aggregate
        so that the pass before stays visible."""
        if kind == "msg":
            piece = "SRC"
        else:
            piece = "DST" if self.bypassing else "AGG"
        lines = []
        first = temps[0]
        if self.rng.random() < 0.6:
            lines.append(f"MUL T0, {piece}, {first}, 14")
        else:
            lines.append(f"ADD T0, {piece}, {first}")
        for temp in temps[1:]:
            lines.append(self._pick([f"ADD T0, T0, {temp}", f"SUB T0, T0, {temp}",
                                     f"MUL T0, T0, {temp}, 14"]))

        # Keep the node's own value in most updates, so that nodes without edges carry on
        if kind == "upd" and self.rng.random() < 0.7:
            lines.append("ADD T0, T0, DST")
        return lines

    def _sequence(self, kind, blocks, most):
        """An op sequence of table blocks, each in its own temporary, folded into T0."""
        lines = []
        temps = []
        for index, block in enumerate(blocks):
            temp = ["T1", "T2", "T3"][index]
            if block == "uniform":
                lines += self._uniform_table(kind, temp)
            elif block == "decoy":
                lines += self._decoy_table(kind, temp)
            else:
                lines += self._lanes_table(kind, temp)
            temps.append(temp)
        lines += self._combine(kind, temps)

        # Pad with ALU ops up to a length that makes some items loop
        room = most - len(lines)
        if room > 0 and self.rng.random() < 0.5:
            extra = int(self.rng.integers(1, room + 1))
            for _ in range(extra):
                lines.append(self._pick(["ADD T0, T0, C0", "SHR T0, T0, 1",
                                         "LRELU T0, T0, C1, 10", "SUB T0, T0, C2"]))
        if len(lines) > most:
            return None
        return "".join(f"    {kind} {line}\n" for line in lines)

    def _draw(self, kind, blocks, most):
        """Redraw a sequence until it fits its length limit."""
        for _ in range(100):
            text = self._sequence(kind, blocks, most)
            if text is not None:
                return text
        raise ValueError(f"no {kind} sequence of {' '.join(blocks)} fits {most} ops")

    def _alu(self, kind, count):
        """ALU ops that build T0 from operands of 16 lanes and never cancel one out."""
        main = "SRC" if kind == "msg" else ("DST" if self.bypassing else "AGG")
        others = [piece for piece in self._pieces(kind) if piece != main]
        lines = [f"ADD T0, {main}, {self._pick(others + ['C0', 'C1'])}"]
        for _ in range(count - 1):
            lines.append(self._pick([
                f"ADD T0, T0, {self._pick(others + ['C2'])}", "SHR T0, T0, 1",
                f"MUL T0, T0, C{int(self.rng.integers(4))}, 10", "LRELU T0, T0, C0, 10",
                "MUL T0, T0, DSC, 13", f"MAX T0, T0, {self._pick(others)}",
                f"MIN T0, {self._pick(others)}, T0"]))
        return "".join(f"    {kind} {line}\n" for line in lines)

    def _plain_update(self):
        return self._alu("upd", int(self.rng.integers(1, 4)))

    def _scalar_write(self):
        """An SCW of one lane into s2, which later DSC and SSC reads see."""
        if self.rng.random() < 0.3:
            return f"    upd SCW T1, AGG, ZERO, {(self._lane() << 2) | 2}\n"
        return ""

    def _width(self, most=WIDTH):
        """Mostly the whole width, so that passes keep their chunks."""
        draw = self.rng.random()
        if draw < 0.6:
            return most
        low = 1 if draw < 0.7 else max(1, most // 2)
        return int(self.rng.integers(low, most + 1))

    # Passes

    def _chain_regions(self):
        """Source and destination regions of a routed pass, one of them the last region
        written and the other one at least as wide where there is one."""
        last, width = self.last
        wide = [region for region, written in self.widths.items() if written >= width]
        other = int(self.rng.choice(wide))
        src, dst = (last, other) if self.rng.random() < 0.5 else (other, last)
        if self.rng.random() < 0.3:
            src = dst = last
        return src, dst

    def routed(self, image, message, update, aggregator=None, gemm=False):
        """A routed pass with the given message and update sequences."""
        if gemm:
            gemm_in, in_width = self.last
            target = self._free({gemm_in})
            settings, width = self._gemm(image, gemm_in, in_width=in_width,
                                         out_width=int(self.rng.integers(33, WIDTH + 1)))
            self._wrote(target, width)
            src = dst = target
            head = f"pass route gemm gemm_out={target} {settings}"
            out = self._free({gemm_in, target})
        else:
            src, dst = self._chain_regions()
            most = min(self.widths[src], self.widths[dst], WIDTH)
            width = most if self.rng.random() < 0.8 else self._width(most)
            head = f"pass route gemm_out={src} in_width={width} out_width={width} " \
                f"const={image['const']}"
            out = self._free({src, dst})
        aggregator = aggregator or str(self.rng.choice(["sum", "max", "min", "mean"]))
        if aggregator == "sum" and self.rng.random() < 0.7:
            # Scale the messages down, since a star sums 63 of them
            message += "    msg SHR T0, T0, 3\n" if message.count("    msg ") < 8 else ""
        text = f"{head} src={src} dst={dst} out={out} edge_chunk=0 agg={aggregator}"
        if aggregator == "std":
            text += f" agg_shift={int(self.rng.integers(2, 8))}"
        text += "\n" + message + update
        self._wrote(out, width)
        return text

    def bypass(self, image, update):
        """A bypass update of the last region written."""
        dst, width = self.last
        out = self._free({dst})
        text = f"pass gemm_out={dst} in_width={width} out_width={width} " \
            f"const={image['const']} dst={dst} out={out}\n" + update
        self._wrote(out, width)
        return text

    def chained_gemm(self, image):
        """A GEMM pass of three chunks that reads the whole of the last region."""
        gemm_in, in_width = self.last
        out = self._free({gemm_in})
        settings, width = self._gemm(image, gemm_in, in_width=in_width,
                                     out_width=int(self.rng.integers(33, WIDTH + 1)))
        self._wrote(out, width)
        return f"pass gemm gemm_out={out} {settings}\n"

    def uniform_blocks(self):
        """One or two lane-uniform table ops, sometimes beside a 16-lane one."""
        blocks = ["uniform"] * int(self.rng.integers(1, 3))
        if self.rng.random() < 0.25:
            blocks.insert(int(self.rng.integers(len(blocks) + 1)), "lanes")
        return blocks

    def lanes_update(self):
        blocks = ["lanes"] * (2 if self.rng.random() < 0.2 else 1)
        return self._scalar_write() + self._draw("upd", blocks, 11)

    def pass_of(self, image, kind):
        self.bypassing = kind.endswith("bypass")
        if kind in ("uniform", "mixed"):
            mixed = kind == "mixed" or self.rng.random() < 0.8
            update = self.lanes_update() if mixed else self._plain_update()
            return self.routed(image, self._draw("msg", self.uniform_blocks(), 8), update)
        if kind == "uniform_std":
            update = self.lanes_update() if self.rng.random() < 0.5 else ""
            return self.routed(image, self._draw("msg", self.uniform_blocks(), 8), update,
                               aggregator="std")
        if kind == "uniform_gemm":
            return self.routed(image, self._draw("msg", self.uniform_blocks(), 8),
                               self.lanes_update(), gemm=True)
        if kind == "uniform_bypass":
            blocks = ["uniform", "lanes"] if self.rng.random() < 0.5 else ["uniform"]
            return self.bypass(image, self._draw("upd", blocks, 12))
        if kind == "uniform_update":
            blocks = ["uniform", "lanes"] if self.rng.random() < 0.5 else ["uniform"]
            return self.routed(image, self._draw("msg", ["lanes"], 8),
                               self._draw("upd", blocks, 12))
        if kind == "uniform_both":
            blocks = ["uniform", "lanes"] if self.rng.random() < 0.5 else ["uniform"]
            return self.routed(image, self._draw("msg", self.uniform_blocks(), 8),
                               self._draw("upd", blocks, 12))
        if kind == "uniform_decoy":
            blocks = ["uniform", "decoy"] if self.rng.random() < 0.5 else ["decoy", "uniform"]
            return self.routed(image, self._draw("msg", blocks, 8), self.lanes_update())
        if kind == "plain":
            aggregator = str(self.rng.choice(["sum", "max", "min", "mean", "std"]))
            return self.routed(image, self._alu("msg", int(self.rng.integers(1, 7))),
                               self._plain_update(), aggregator=aggregator)
        if kind == "lanes":
            return self.routed(image, self._draw("msg", ["lanes"], 8), self.lanes_update())
        if kind == "lanes_std":
            return self.routed(image, self._alu("msg", 2), self.lanes_update(),
                               aggregator="std")
        if kind == "decoy":
            return self.routed(image, self._draw("msg", ["decoy"], 8), self._plain_update())
        if kind == "lanes_bypass":
            return self.bypass(image, self._draw("upd", ["lanes"], 12))
        return self.chained_gemm(image)

    def build_layers(self, layer_kinds):
        """Program bodies and layer images, each layer opened by a GEMM pass."""
        layers = []
        for kinds in layer_kinds:
            image = {"data": bytearray(), "const": 0}
            image["data"] += gcn.const_tile(
                self.rng, [self.rng.integers(-600, 601, size=MAX_WIDTH) for _ in range(4)],
                MAX_WIDTH)
            body = self.chained_gemm(image)
            self.kinds.append("gemm")
            for kind in kinds:
                body += self.pass_of(image, kind)
                self.kinds.append(kind)
            layers.append((image, body))
        return layers


def alternating_kinds(rng, count, start_uniform):
    """Pass kinds that alternate between a lane-uniform table op and none."""
    kinds = []
    uniform = start_uniform
    for _ in range(count):
        pool = UNIFORM_KINDS if uniform else OTHER_KINDS
        kinds.append(pool[int(rng.integers(len(pool)))])
        uniform = not uniform
    return kinds


def uniform_program(built, rng, node_width, layer_kinds):
    """A lane-uniform program placed in the case."""
    program = UniformProgram(rng, node_width)
    layers = program.build_layers(layer_kinds)
    layer_images = [{"data": bytes(image["data"])} for image, _ in layers]
    weight_base, offsets = built.weights(layer_images)
    out_region, out_width = program.last
    text = f"program regions={REGIONS} wpn=2 out_kind=node out_region={out_region} " \
        f"out_width={out_width}\n"
    for layer, (image, body) in enumerate(layers):
        text += f"layer image_offset={offsets[layer]} image_tiles={len(image['data']) // 1024} " \
            f"edge_word_offset={2 * layer} edge_words=2\n" + body
    data, _ = asm.assemble(text)
    return {"program_addr": built.program(data), "weight_base": weight_base, "text": text,
            "kinds": program.kinds}


@case
def program_uniform(seed):
    """Random programs with table ops on lane-uniform operands in message sequences and
    16-lane ones in update sequences, on molecules, stars and graphs without edges."""
    built = new_case("program_uniform", seed)
    rng = gcn_setup.rng_for(seed, 305)
    built.enable()
    plans = [
        # Run a lane-uniform message op beside a 16-lane update op first
        [["mixed", "plain", "uniform_std", "lanes", "uniform_decoy", "plain",
          "uniform_both"]],
        [alternating_kinds(rng, 5, start_uniform=True)],
        [alternating_kinds(rng, 2, start_uniform=False),
         alternating_kinds(rng, 2, start_uniform=True)],
    ]
    for job, layer_kinds in enumerate(plans):
        cfg = gcn.GcnConfig(node_width=int(rng.integers(16, 65)), hidden=MAX_WIDTH,
                            graph_output=False)
        params = gcn.make_params(rng, cfg)
        table_addr, _, _ = built.tables(params["node_tables"], params["edge_tables"],
                                        cfg.node_width, gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
        setup = uniform_program(built, rng, cfg.node_width, layer_kinds)
        print(f"program_uniform: job {job}, passes {' '.join(setup['kinds'])}")

        # Pile the most items on one MPU in the first job, where the stage is in and out
        # most often
        hub = 64 if job == 0 else int(rng.integers(24, 41))
        batch = [
            gcn_setup.star(rng, hub, int(rng.integers(hub)), name=f"star {hub}"),
            gcn_setup.molecule(rng, int(rng.integers(16, 33)), name="molecule"),
            gcn_setup.isolated(rng, int(rng.integers(1, 17)), name="no edges"),
            gcn_setup.molecule(rng, int(rng.integers(2, 13)), name="small molecule"),
            gcn_setup.star(rng, int(rng.integers(8, 33)), 0, name="star at node 0"),
        ]
        fields = built.job(setup["program_addr"], table_addr, setup["weight_base"], batch,
                           64 * 64 * 2)
        expect = built.submit(fields, ring=job % 2)
        for graph, result in zip(batch, expect.graphs):
            assert result.outcomes[0].code == lay.ERR_NONE, graph.name
        flags = sum(bool(result.outcomes[0].flag) for result in expect.graphs)
        print(f"program_uniform: job {job}, {flags} of {len(batch)} graphs set the overflow flag")
    built.wait(len(plans))
    return finish(built, 1)
