// ============================================================================
// cq_window.cpp : weighted union-find growth and peeling of one window
// ============================================================================
#include <algorithm>
#include <climits>
#include <cstdio>
#include <cstdlib>

#include "cq_model.h"

namespace cq {

namespace {

[[noreturn]] void fail(const char* what) {
  std::fprintf(stderr, "cq_model: %s\n", what);
  std::abort();
}

const int kOpposite[6] = {SE, SW, NE, NW, NEXT, PREV};

// ----------------------------------------------------------------------------
// Window graph
// ----------------------------------------------------------------------------
// Spatial edge ids come first (round * Q + qubit), then temporal edge ids
// (lower round * S + stab), then the time-boundary edges below (slot R-1)
// and above (slot R).
enum Link { LINK_NONE, LINK_NODE, LINK_BOUNDARY, LINK_TIME_BOUNDARY };

struct Graph {
  const Geometry& geo;
  int rounds, stabs, qubits;
  bool open_below, open_above;
  int ws, wt;

  int nodes() const { return rounds * stabs; }
  int edges() const { return rounds * qubits + (rounds + 1) * stabs; }

  // Edge of (node, dir): id, link type and the other node (-1 when none)
  Link link(int node, int dir, int* edge, int* other) const {
    int r = node / stabs;
    int s = node % stabs;
    *other = -1;
    *edge = -1;
    if (dir < 4) {
      EdgeKind k = geo.kind(s, dir);
      if (k == EDGE_NONE) return LINK_NONE;
      *edge = r * qubits + geo.qubit(s, dir);
      if (k == EDGE_BOUNDARY) return LINK_BOUNDARY;
      *other = r * stabs + geo.nbr(s, dir);
      return LINK_NODE;
    }
    int base = rounds * qubits;
    if (dir == PREV) {
      if (r > 0) {
        *edge = base + (r - 1) * stabs + s;
        *other = node - stabs;
        return LINK_NODE;
      }
      if (!open_below) return LINK_NONE;
      *edge = base + (rounds - 1) * stabs + s;
      return LINK_TIME_BOUNDARY;
    }
    if (r < rounds - 1) {
      *edge = base + r * stabs + s;
      *other = node + stabs;
      return LINK_NODE;
    }
    if (!open_above) return LINK_NONE;
    *edge = base + rounds * stabs + s;
    return LINK_TIME_BOUNDARY;
  }

  int full_support(int dir) const { return 2 * (dir < 4 ? ws : wt); }
};

// ----------------------------------------------------------------------------
// Cluster table
// ----------------------------------------------------------------------------
struct Clusters {
  std::vector<int> parent, size;
  std::vector<uint8_t> parity, boundary;
  std::vector<long> bedge;
  std::vector<std::vector<int>> members;

  int find(int x) {
    while (parent[x] != x) {
      parent[x] = parent[parent[x]];
      x = parent[x];
    }
    return x;
  }

  void unite(int a, int b) {
    a = find(a);
    b = find(b);
    if (a == b) return;
    bool a_wins = size[a] > size[b] || (size[a] == size[b] && a < b);
    int root = a_wins ? a : b;
    int child = a_wins ? b : a;
    parent[child] = root;
    size[root] += size[child];
    parity[root] ^= parity[child];
    boundary[root] |= boundary[child];
    bedge[root] = std::min(bedge[root], bedge[child]);
    if (members[root].size() < members[child].size()) members[root].swap(members[child]);
    members[root].insert(members[root].end(), members[child].begin(), members[child].end());
    members[child].clear();
    members[child].shrink_to_fit();
  }
};

}  // namespace

Decoder::Decoder(const Geometry& geo, int max_defects) : geo_(geo), max_defects_(max_defects) {
  if (max_defects < 1) fail("max_defects must be positive");
}

// ----------------------------------------------------------------------------
// Decode
// ----------------------------------------------------------------------------
WindowResult Decoder::decode_window(const WindowDesc& desc, const std::vector<Defect>& defects) const {
  const int stabs = geo_.num_stabs;
  WindowResult result;
  result.frame.assign(geo_.num_qubits, 0);
  result.art_below.assign(stabs, 0);
  result.art_above.assign(stabs, 0);
  result.counts.defects = static_cast<int>(defects.size());

  // Descriptor and defect list sanity
  if (desc.rounds < 1) fail("window with no rounds");
  if (desc.ws < 1 || desc.ws > 4 || desc.wt < 1 || desc.wt > 4) fail("weight outside 1 to 4");
  if (desc.core_first < 0 || desc.core_last < desc.core_first || desc.core_last >= desc.rounds)
    fail("core rounds outside the window");
  if (desc.is_b && (desc.open_below || desc.open_above)) fail("B window with an open end");
  for (size_t i = 0; i < defects.size(); ++i) {
    const Defect& x = defects[i];
    if (x.round < 0 || x.round >= desc.rounds || x.stab < 0 || x.stab >= stabs) fail("defect outside the window");
    if (i > 0) {
      const Defect& y = defects[i - 1];
      if (y.round > x.round || (y.round == x.round && y.stab >= x.stab)) fail("defects not strictly ascending");
    }
  }

  // A window dispatched with its reasons sends the end beat alone, so nothing is loaded
  if (desc.reason_in) {
    result.reason = desc.reason_in;
    result.counts.defects = 0;
    return result;
  }
  if (static_cast<int>(defects.size()) > max_defects_) {
    result.reason = R_OVERFLOW;
    return result;
  }
  result.decoded = true;

  Graph graph{geo_, desc.rounds, stabs, geo_.num_qubits, desc.open_below, desc.open_above, desc.ws, desc.wt};
  const int num_nodes = graph.nodes();
  const int num_defects = static_cast<int>(defects.size());

  // Load
  std::vector<int> owner(num_nodes, -1);
  Clusters cl;
  cl.parent.resize(num_defects);
  cl.size.assign(num_defects, 1);
  cl.parity.assign(num_defects, 1);
  cl.boundary.assign(num_defects, 0);
  cl.bedge.assign(num_defects, LONG_MAX);
  cl.members.resize(num_defects);
  std::vector<int> defect_node(num_defects);
  for (int i = 0; i < num_defects; ++i) {
    int node = defects[i].round * stabs + defects[i].stab;
    defect_node[i] = node;
    owner[node] = i;
    cl.parent[i] = i;
    cl.members[i].push_back(node);
  }

  // Growth rounds
  std::vector<uint8_t> support(graph.edges(), 0);
  std::vector<uint8_t> gain(graph.edges(), 0);
  struct EdgeEnd { int node, dir; };
  std::vector<EdgeEnd> touched;
  std::vector<EdgeEnd> newly;
  std::vector<int> odd_roots;
  const int round_limit = 4 * (desc.rounds + 2 * geo_.d) * 8 + 64;

  for (;;) {
    odd_roots.clear();
    for (int i = 0; i < num_defects; ++i)
      if (cl.parent[i] == i && cl.parity[i] && !cl.boundary[i]) odd_roots.push_back(i);
    if (odd_roots.empty()) break;
    if (++result.counts.growth_rounds > round_limit) fail("growth does not terminate");

    // Growth from the snapshot
    touched.clear();
    for (int root : odd_roots) {
      for (int node : cl.members[root]) {
        bool frontier = false;
        for (int dir = 0; dir < 6; ++dir) {
          int edge, other;
          if (graph.link(node, dir, &edge, &other) == LINK_NONE) continue;
          if (support[edge] >= graph.full_support(dir)) continue;
          frontier = true;
          if (gain[edge] == 0) touched.push_back({node, dir});
          gain[edge]++;
        }
        if (frontier) result.counts.frontier_visits++;
      }
    }

    // Newly full edges
    newly.clear();
    for (const EdgeEnd& t : touched) {
      int edge, other;
      graph.link(t.node, t.dir, &edge, &other);
      int full = graph.full_support(t.dir);
      int grown = std::min(full, support[edge] + gain[edge]);
      gain[edge] = 0;
      support[edge] = static_cast<uint8_t>(grown);
      if (grown == full) newly.push_back(t);
    }
    result.counts.newly_full += static_cast<int>(newly.size());

    // Fusion
    for (const EdgeEnd& f : newly) {
      int node = f.node;
      int dir = f.dir;
      int edge, other;
      Link kind = graph.link(node, dir, &edge, &other);
      if (owner[node] < 0) fail("newly full edge without a cluster end");
      int root = cl.find(owner[node]);
      if (kind == LINK_BOUNDARY || kind == LINK_TIME_BOUNDARY) {
        cl.boundary[root] = 1;
        long key = (static_cast<long>(node) << 3) | dir;
        cl.bedge[root] = std::min(cl.bedge[root], key);
      } else if (owner[other] < 0) {
        owner[other] = root;
        cl.members[root].push_back(other);
      } else {
        cl.unite(root, owner[other]);
      }
    }
  }

  for (int i = 0; i < num_defects; ++i)
    if (cl.parent[i] == i) result.counts.cluster_nodes += static_cast<int>(cl.members[i].size());

  // Spanning forest
  std::vector<uint8_t> visited(num_nodes, 0);
  std::vector<int8_t> parent_dir(num_nodes, -1);
  std::vector<int> order;
  size_t head = 0;
  for (int i = 0; i < num_defects; ++i) {
    if (visited[defect_node[i]]) continue;
    int root = cl.find(i);
    int start = defect_node[i];
    int start_dir = -1;
    if (cl.boundary[root]) {
      start = static_cast<int>(cl.bedge[root] >> 3);
      start_dir = static_cast<int>(cl.bedge[root] & 7);
    }
    if (visited[start]) fail("tree root already visited");
    visited[start] = 1;
    parent_dir[start] = static_cast<int8_t>(start_dir);
    order.push_back(start);
    while (head < order.size()) {
      int node = order[head++];
      for (int dir = 0; dir < 6; ++dir) {
        int edge, other;
        Link kind = graph.link(node, dir, &edge, &other);
        if (kind != LINK_NODE) continue;
        if (support[edge] < graph.full_support(dir)) continue;
        if (visited[other]) continue;
        visited[other] = 1;
        parent_dir[other] = static_cast<int8_t>(kOpposite[dir]);
        order.push_back(other);
      }
    }
    if (!visited[defect_node[i]]) fail("defect not reached by its own tree");
  }

  // Peel walk
  std::vector<uint8_t> mark(num_nodes, 0);
  for (int node : defect_node) mark[node] = 1;
  bool internal = false;
  for (size_t idx = order.size(); idx-- > 0;) {
    int node = order[idx];
    if (!mark[node]) continue;
    int dir = parent_dir[node];
    if (dir < 0) {
      internal = true;
      continue;
    }
    mark[node] = 0;
    int edge, other;
    graph.link(node, dir, &edge, &other);
    if (other >= 0) mark[other] ^= 1;
    result.emitted.push_back({node / stabs, node % stabs, dir});
  }

  // Self-check: the emitted edges cancel the defects exactly
  if (!internal) {
    std::vector<uint8_t> residual(num_nodes, 0);
    std::vector<uint8_t> used(graph.edges(), 0);
    for (int node : defect_node) residual[node] ^= 1;
    for (const EdgeRef& e : result.emitted) {
      int node = e.round * stabs + e.stab;
      int edge, other;
      graph.link(node, e.dir, &edge, &other);
      if (used[edge]++) fail("an edge was emitted twice");
      residual[node] ^= 1;
      if (other >= 0) residual[other] ^= 1;
    }
    for (int node = 0; node < num_nodes; ++node)
      if (residual[node]) fail("emitted edges do not cancel the window's defects");
  }

  if (internal) {
    result.reason = R_INTERNAL;
    return result;
  }

  // Ownership filter
  for (const EdgeRef& e : result.emitted) {
    int node = e.round * stabs + e.stab;
    int edge, other;
    Link kind = graph.link(node, e.dir, &edge, &other);
    if (kind == LINK_TIME_BOUNDARY) continue;
    if (e.dir < 4) {
      if (!desc.is_b && (e.round < desc.core_first || e.round > desc.core_last)) continue;
      result.frame[geo_.qubit(e.stab, e.dir)] ^= 1;
      result.committed.push_back(e);
      continue;
    }
    int lower = e.dir == PREV ? e.round - 1 : e.round;
    int upper = lower + 1;
    if (!desc.is_b) {
      bool lower_in = lower >= desc.core_first && lower <= desc.core_last;
      bool upper_in = upper >= desc.core_first && upper <= desc.core_last;
      if (!lower_in && !upper_in) continue;
      if (lower == desc.core_first - 1) result.art_below[e.stab] ^= 1;
      if (lower == desc.core_last) result.art_above[e.stab] ^= 1;
    }
    result.committed.push_back(e);
  }
  result.flip = geo_.logical_parity(result.frame);
  return result;
}

}  // namespace cq
