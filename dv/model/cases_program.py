"""Top-level cases of accumulating and in-place passes, and of ops and scalar values that
the model programs leave out."""

import numpy as np

import gcn_setup
import pgn_asm as asm
import pgn_gcn as gcn
import pgn_gin as gin
import pgn_layout as lay
from cases_gin import gin_config, same_words, submit
from gen_case import case, finish, new_case

REGIONS = 6
MAX_WIDTH = 64


# Random programs


class RandomProgram:
    """A random program of one or two layers over GCN tables, kept inside the rules.

    Every pass reads a region only within the width last written there, names regions
    so that no rule of the specification is left open, and records its kind.
    """

    def __init__(self, rng, node_width):
        self.rng = rng
        self.widths = {0: node_width}
        self.kinds = []
        self.last = (0, node_width)

    def _wrote(self, region, width):
        self.widths[region] = width
        self.last = (region, width)

    # Draws

    def _width(self, most=MAX_WIDTH):
        """Mostly wide, sometimes down to one feature."""
        low = 1 if self.rng.random() < 0.2 else max(1, most // 2)
        return int(self.rng.integers(low, most + 1))

    def _written(self, at_least=1, exclude=()):
        choices = [region for region, width in self.widths.items() if region not in exclude]
        wide = [region for region in choices if self.widths[region] >= at_least]
        return int(self.rng.choice(wide or choices))

    def _free(self, exclude):
        return int(self.rng.choice([r for r in range(REGIONS) if r not in exclude]))

    def _ops(self, kind, operands, count):
        """Op lines whose last op writes T0."""
        lines = []
        for index in range(count):
            dst = "T0" if index == count - 1 else f"T{int(self.rng.integers(1, 4))}"
            first = str(self.rng.choice(operands + ["T1", "T2"] if index else operands))
            second = str(self.rng.choice(operands + ["C0", "C1", "C2", "C3"]))
            name = str(self.rng.choice(["ADD", "SUB", "MUL", "RELU", "MAX", "MIN", "SHR",
                                        "LRELU"]))
            if name in ("ADD", "SUB", "MAX", "MIN"):
                lines.append(f"    {kind} {name} {dst}, {first}, {second}")
            elif name == "MUL":
                lines.append(f"    {kind} MUL {dst}, {first}, C{int(self.rng.integers(4))}, "
                             f"{int(self.rng.integers(8, 12))}")
            elif name == "LRELU":
                lines.append(f"    {kind} LRELU {dst}, {first}, C0, 10")
            elif name == "SHR":
                lines.append(f"    {kind} SHR {dst}, {first}, {int(self.rng.integers(1, 3))}")
            else:
                lines.append(f"    {kind} RELU {dst}, {first}")
        return "\n".join(lines) + "\n"

    def _matrix(self, outputs, inputs):
        return self.rng.integers(-300, 301, size=(outputs, inputs)).astype(np.int64)

    def _gemm(self, image, gemm_in, in_width=None, out_width=None):
        """GEMM settings and their tiles, with a shift that keeps most outputs in range."""
        in_width = in_width or self._width(self.widths[gemm_in])
        out_width = out_width or self._width()
        tile = len(image["data"]) // 1024
        image["data"] += gcn.gemm_tiles(self.rng, self._matrix(out_width, in_width))
        shift = 8 + int(np.ceil(np.log2(in_width + 1) / 2)) + int(self.rng.integers(0, 3))
        return (f"gemm_in={gemm_in} in_width={in_width} tile={tile} shift={shift} "
                f"out_width={out_width} const={image['const']}", out_width)

    # Pass kinds

    def gemm(self, image):
        gemm_in = self._written()
        out = self._free({gemm_in})
        settings, width = self._gemm(image, gemm_in)
        self._wrote(out, width)
        return f"pass gemm gemm_out={out} {settings}\n"

    def acc(self, image, update=False):
        target = self._written(exclude={0})
        gemm_in = self._written(exclude={target})
        settings, width = self._gemm(image, gemm_in, out_width=self._width(self.widths[target]))
        text = f"pass gemm acc gemm_out={target} {settings}"
        self._wrote(target, width)
        if update:
            # The update reads the accumulated results, or another written region
            dst = target if self.rng.random() < 0.5 else self._written(width, {gemm_in})
            out = self._free({gemm_in, target, dst})
            text += f" dst={dst} out={out}\n" + self._ops("upd", ["DST", "SRC"],
                                                          int(self.rng.integers(1, 4)))
            self._wrote(out, width)
        else:
            text += "\n"
        return text

    def in_place(self, image):
        gemm_in = self._written()
        target = self._free({gemm_in, 0})
        settings, width = self._gemm(image, gemm_in)
        self._wrote(target, width)
        return (f"pass gemm gemm_out={target} {settings} dst={target} out={target}\n"
                + self._ops("upd", ["DST", "SRC"], int(self.rng.integers(1, 5))))

    def route(self, image, gemm=None):
        """A route-only pass, or one under a plain or accumulating GEMM stage."""
        head = "pass route"
        if gemm is None:
            src = self._written(16)
            dst = self._written(16)
            width = self._width(min(self.widths[src], self.widths[dst]))
            out = self._free({src, dst})
            head += f" gemm_out={src} in_width={width} out_width={width} const={image['const']}"
        elif gemm == "plain":
            gemm_in = self._written()
            target = self._free({gemm_in})
            settings, width = self._gemm(image, gemm_in)
            self._wrote(target, width)
            src = dst = target
            out = self._free({gemm_in, target})
            head += f" gemm gemm_out={target} {settings}"
        else:
            target = self._written(16, {0})
            gemm_in = self._written(exclude={target})
            src = self._written(16)
            dst = self._written(16)
            most = min(self.widths[src], self.widths[dst], self.widths[target])
            settings, width = self._gemm(image, gemm_in, out_width=self._width(most))
            out = self._free({gemm_in, target, src, dst})
            head += f" gemm acc gemm_out={target} {settings}"
            self._wrote(target, width)
        aggregator = str(self.rng.choice(["sum", "max", "min", "mean", "std"]))
        text = f"{head} src={src} dst={dst} out={out} edge_chunk=0 agg={aggregator}"
        if aggregator == "std":
            text += f" agg_shift={int(self.rng.integers(2, 8))}"
        text += "\n" + self._ops("msg", ["SRC", "DST", "EDGE"], int(self.rng.integers(1, 4)))
        if self.rng.random() < 0.6:
            text += self._ops("upd", ["AGG", "DST"], int(self.rng.integers(1, 3)))
        self._wrote(out, width)
        return text

    def build(self, layer_kinds):
        """Program text and layer images for a list of pass kinds per layer."""
        text = ""
        images = []
        for kinds in layer_kinds:
            image = {"data": bytearray()}
            image["const"] = 0
            image["data"] += gcn.const_tile(
                self.rng, [self.rng.integers(-600, 601, size=MAX_WIDTH) for _ in range(4)],
                MAX_WIDTH)
            body = ""
            for kind in kinds:
                if kind == "gemm":
                    body += self.gemm(image)
                elif kind in ("acc", "acc_update"):
                    body += self.acc(image, kind == "acc_update")
                elif kind == "in_place":
                    body += self.in_place(image)
                elif kind == "route":
                    body += self.route(image)
                elif kind == "gemm_route":
                    body += self.route(image, "plain")
                elif kind == "acc_route":
                    body += self.route(image, "acc")
                self.kinds.append(kind)
            images.append((image, body))
        return images


def random_program(built, rng, tables):
    """A random program with accumulating and in-place passes, placed in the case."""
    node_width = tables["node_width"]
    program = RandomProgram(rng, node_width)
    extra = ["gemm", "acc", "acc_update", "in_place", "route", "gemm_route", "acc_route"]

    # Each early start is met at least once: in place after route-only, GEMM-only after
    # in place
    first = ["gemm", "route", "in_place", "gemm", "acc_update"]
    first += [str(kind) for kind in rng.choice(extra, size=int(rng.integers(1, 3)))]
    second = ["acc", "in_place", "gemm", "acc_route"]
    second += [str(kind) for kind in rng.choice(extra, size=int(rng.integers(0, 3)))]
    layers = program.build([first, second])
    layer_images = [{"data": bytes(image["data"])} for image, _ in layers]
    weight_base, offsets = built.weights(layer_images)

    # Write back the region of the last pass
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
def program_random(seed):
    """Random programs with accumulating and in-place passes, on random graphs."""
    built = new_case("program_random", seed)
    rng = gcn_setup.rng_for(seed, 301)
    built.enable()
    for job in range(2):
        cfg = gcn.GcnConfig(node_width=int(rng.integers(16, 65)), hidden=MAX_WIDTH,
                            graph_output=False)
        params = gcn.make_params(rng, cfg)
        table_addr, _, _ = built.tables(params["node_tables"], params["edge_tables"],
                                        cfg.node_width, gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
        setup = random_program(built, rng, {"node_width": cfg.node_width})
        print(f"program_random: job {job}, passes {' '.join(setup['kinds'])}")
        batch = [gcn_setup.molecule(rng, int(rng.integers(1, 65)), name=f"molecule {index}")
                 for index in range(5)]
        batch.append(gcn_setup.random_graph(rng, 48, 400, name="random 48"))
        fields = built.job(setup["program_addr"], table_addr, setup["weight_base"], batch,
                           64 * 64 * 2)
        expect = built.submit(fields, ring=job % 2)
        flags = sum(bool(result.outcomes[0].flag) for result in expect.graphs)
        print(f"program_random: job {job}, {flags} of {len(batch)} graphs set the overflow flag")
    built.wait(2)
    return finish(built, 1)


# GIN in-place program


@case
def gin_early_start(seed):
    """Two GIN layers on graphs of 48 to 64 nodes, so that the in-place pass starts under
    the routed pass before it and the second linear layer under the in-place pass."""
    built = new_case("gin_early_start", seed)
    rng = gcn_setup.rng_for(seed, 302)
    cfg = gin_config(rng, layers=2, graph_output=False)
    setup = gin.place(built, rng, cfg)
    batch = [
        gcn_setup.random_graph(rng, 64, 600, name="random 64"),
        gcn_setup.molecule(rng, 64, name="molecule 64"),
        gcn_setup.random_graph(rng, 56, 200, name="random 56"),
        gcn_setup.molecule(rng, 48, name="molecule 48"),
    ]
    built.enable()
    submit(built, setup, batch, node_level=True)
    built.wait(1)
    return finish(built, 1)


@case
def gin_empty_pair(seed):
    """Graphs without edges beside normal partners under the in-place GIN program, then
    each partner alone."""
    built = new_case("gin_empty_pair", seed)
    rng = gcn_setup.rng_for(seed, 303)
    cfg = gin_config(rng, layers=2, graph_output=False)
    setup = gin.place(built, rng, cfg)
    batch = [
        gcn_setup.isolated(rng, 64, name="64 nodes without edges"),
        gcn_setup.molecule(rng, 40, name="partner molecule 40"),
        gcn_setup.isolated(rng, 1, name="one node"),
        gcn_setup.molecule(rng, 12, name="partner molecule 12"),
    ]
    built.enable()
    together = submit(built, setup, batch, node_level=True)
    solo = [1, 3]
    for index in solo:
        alone = submit(built, setup, [batch[index]], node_level=True)
        assert same_words(alone.graphs[0], together.graphs[index]), batch[index].name
    built.wait(1 + len(solo))
    return finish(built, 1)


# Message ops and aggregator and scalar pairs that no model program uses

# The low two bits of an immediate also select the scalar value that SSC or DSC reads, so
# each MUL's shift is picked for its value (12 and 16 read s0, 13 and 17 s1, 14 s2).
COVER_PROGRAM = """\
program regions=6 wpn=2 out_kind=node out_region=4 out_width=48
layer image_offset={offset} image_tiles={tiles} edge_word_offset=0 edge_words=2
pass gemm gemm_in=0 gemm_out=1 in_width=40 tile=0 shift=12 out_width=48
pass route in_width=48 const={const} out_width=48 src=1 dst=1 out=2 agg=min
    msg MUL T1, SRC, SSC, 16
    msg NOP T1, T2
    msg SHL T2, EDGE, 1
    msg MIN T0, T1, T2
    msg MUL T3, DST, DSC, 13
    msg ADD T0, T0, T3
    upd MUL T1, AGG, DSC, 14
    upd ADD T2, SSC, ZERO, 3
    upd SHL T2, T2, 4
    upd ADD T0, T1, T2
    upd ADD T0, T0, DST
pass route in_width=48 const={const} out_width=48 src=2 dst=1 out=3 agg=std agg_shift=4
    msg SUB T1, SRC, DST
    msg MUL T0, T1, SSC, 14
    msg ADD T2, DSC, ZERO, 3
    msg SHL T2, T2, 3
    msg NOP T0
    msg ADD T0, T0, T2
    msg MIN T0, T0, EDGE
    upd MUL T1, AGG, DSC, 12
    upd MUL T2, DST, SSC, 17
    upd ADD T0, T1, T2
    upd ADD T0, T0, C0
pass route in_width=48 out_width=48 src=3 dst=2 out=4 agg=max
    msg MUL T1, SRC, SSC, 14
    msg ADD T2, DSC, ZERO, 3
    msg SHL T2, T2, 2
    msg ADD T0, T1, T2
    msg SQRT T3, SRC
    msg LOG T3, T3
    msg RECIP T3, T3
    msg ADD T0, T0, T3
    upd ADD T0, AGG, DST
"""


@case
def program_cover(seed):
    """NOP, SHL, MIN, SQRT, LOG and RECIP in message sequences, and the min and std
    aggregators with every scalar value, on small graphs, one without edges and one hub."""
    built = new_case("program_cover", seed)
    rng = gcn_setup.rng_for(seed, 304)
    cfg = gcn.GcnConfig(node_width=40, hidden=48, graph_output=False)
    params = gcn.make_params(rng, cfg)
    table_addr, _, _ = built.tables(params["node_tables"], params["edge_tables"], cfg.node_width,
                                    gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)

    # Place the first layer's weights and one constant vector
    weights = gcn.gemm_tiles(rng, params["w0"])
    constants = gcn.const_tile(rng, [rng.integers(-400, 401, 48)], 48)
    images = [{"data": weights + constants}]
    weight_base, offsets = built.weights(images)
    text = COVER_PROGRAM.format(offset=offsets[0], tiles=len(images[0]["data"]) // 1024,
                                const=len(weights) // 1024)
    program, _ = asm.assemble(text)
    program_addr = built.program(program)

    # Run small graphs, one without edges and one hub of in-degree 39
    batch = [gcn_setup.molecule(rng, int(n), name=f"molecule {n}") for n in (9, 22)]
    batch += [gcn_setup.isolated(rng, 6, name="no edges"),
              gcn_setup.star(rng, 40, 0, name="hub"),
              gcn_setup.random_graph(rng, 24, 120, name="random 24")]
    fields = built.job(program_addr, table_addr, weight_base, batch, 64 * 64 * 2)
    built.enable()
    expect = built.submit(fields)
    for graph, result in zip(batch, expect.graphs):
        assert result.outcomes[0].code == lay.ERR_NONE, graph.name
        print(f"program_cover: {graph.name}, overflow flag {int(bool(result.outcomes[0].flag))}")
    built.wait(1)
    return finish(built, 1)
