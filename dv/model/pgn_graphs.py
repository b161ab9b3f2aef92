"""Graphs and attribute codes for test cases."""

from dataclasses import dataclass, field

import numpy as np


@dataclass
class Graph:
    """A graph in CSR form with source nodes as rows, and its attribute codes."""

    nodes: int
    rowptr: np.ndarray
    colidx: np.ndarray
    node_codes: np.ndarray
    edge_codes: np.ndarray
    num_slots: int = 0
    desc_override: dict = field(default_factory=dict)
    name: str = ""

    @property
    def edges(self):
        return len(self.colidx)

    def edge_list(self):
        result = []
        for node in range(self.nodes):
            for edge in range(self.rowptr[node], self.rowptr[node + 1]):
                result.append((node, int(self.colidx[edge])))
        return result

    def slots_used(self, edge_attr_count):
        if self.edges == 0:
            return 0
        return len(np.unique(self.edge_codes[:self.edges, :edge_attr_count], axis=0))


def from_edges(nodes, edges):
    """CSR of a set of directed (source, destination) pairs."""
    pairs = sorted(set((int(u), int(v)) for u, v in edges))
    rowptr = np.zeros(nodes + 1, dtype=np.int64)
    for u, _ in pairs:
        rowptr[u + 1] += 1
    rowptr = np.cumsum(rowptr)
    colidx = np.array([v for _, v in pairs], dtype=np.int64)
    return rowptr, colidx


def draw_codes(rng, count, vocabs, skew=None):
    """Attribute codes, one column per vocabulary, padded to the record width."""
    width = 16 if len(vocabs) > 4 or count == 0 else 4
    codes = np.zeros((count, width), dtype=np.int64)
    for attr, vocab in enumerate(vocabs):
        if skew is None:
            codes[:, attr] = rng.integers(0, vocab, size=count)
        else:
            common = rng.random(count) < skew
            codes[:, attr] = np.where(common, 0, rng.integers(0, vocab, size=count))
    return codes


def make_graph(rng, nodes, edges, node_vocabs, edge_vocabs, slots=None, name="", skew=None,
               self_loops=False):
    """A graph of distinct random directed edges."""
    candidates = [(u, v) for u in range(nodes) for v in range(nodes) if self_loops or u != v]
    edges = min(edges, len(candidates))
    chosen = rng.choice(len(candidates), size=edges, replace=False) if edges else []
    pairs = [candidates[i] for i in chosen]
    return build(rng, nodes, pairs, node_vocabs, edge_vocabs, slots, name, skew)


def molecule(rng, nodes, node_vocabs, edge_vocabs, slots=None, name="", skew=None):
    """A connected, symmetric graph with a few rings, like a small molecule."""
    pairs = set()
    for node in range(1, nodes):
        parent = int(rng.integers(max(0, node - 3), node))
        pairs.add((node, parent))
        pairs.add((parent, node))
    for _ in range(max(1, nodes // 6)):
        u, v = (int(x) for x in rng.integers(0, nodes, size=2))
        if u != v:
            pairs.add((u, v))
            pairs.add((v, u))
    return build(rng, nodes, sorted(pairs), node_vocabs, edge_vocabs, slots, name, skew,
                 symmetric=True)


def build(rng, nodes, pairs, node_vocabs, edge_vocabs, slots=None, name="", skew=None,
          symmetric=False):
    rowptr, colidx = from_edges(nodes, pairs)
    node_codes = draw_codes(rng, nodes, node_vocabs, skew)
    if node_codes.shape[1] < 16:
        node_codes = np.pad(node_codes, ((0, 0), (0, 16 - node_codes.shape[1])))
    edge_codes = draw_codes(rng, len(colidx), edge_vocabs, skew)[:, :4]
    if edge_codes.shape[1] < 4:
        edge_codes = np.pad(edge_codes, ((0, 0), (0, 4 - edge_codes.shape[1])))
    if symmetric and len(colidx):
        # Give both directions of a bond the same codes
        index = {}
        for u in range(nodes):
            for e in range(rowptr[u], rowptr[u + 1]):
                index[(u, int(colidx[e]))] = e
        for (u, v), e in index.items():
            if u > v and (v, u) in index:
                edge_codes[e] = edge_codes[index[(v, u)]]
    graph = Graph(nodes=nodes, rowptr=rowptr, colidx=colidx, node_codes=node_codes,
                  edge_codes=edge_codes, name=name)
    used = graph.slots_used(len(edge_vocabs)) if len(colidx) else 0
    graph.num_slots = used if slots is None else slots
    return graph


def limit_edge_combinations(graph, edge_vocabs, limit):
    """Reuse the codes of earlier edges so that at most limit combinations remain."""
    seen = []
    for edge in range(graph.edges):
        key = tuple(graph.edge_codes[edge, :len(edge_vocabs)])
        if key in seen:
            continue
        if len(seen) < limit:
            seen.append(key)
        else:
            graph.edge_codes[edge, :len(edge_vocabs)] = seen[edge % len(seen)]
    return graph
