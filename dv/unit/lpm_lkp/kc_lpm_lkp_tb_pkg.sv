package kc_lpm_lkp_tb_pkg;

  import kc_pkg::*;

  localparam int KeyW = LPM_KEY_W;
  localparam int BucketMax = L3_SLOTS;
  localparam int PivotMax = L2_BANKS * L2_PIVOTS;

  typedef logic [KeyW-1:0] tb_key_t;

  // one route of the reference set; len is the address length
  typedef struct packed {
    logic                  ipv6;
    logic [VRF_W-1:0]      vrf;
    logic [LPM_ADDR_W-1:0] addr;
    logic [6:0]            len;
    logic [NEXTHOP_W-1:0]  nexthop;
  } tb_route_t;

  typedef struct packed {
    logic    ipv6;
    tb_key_t key;
    int      len;
  } tb_entry_key_t;

  function automatic tb_key_t tb_cut(input int len);
    return (len <= 0) ? '0 : ~({KeyW{1'b1}} >> len);
  endfunction

  function automatic logic [LPM_ADDR_W-1:0] tb_addr_cut(input int len);
    return (len <= 0) ? '0 : ~({LPM_ADDR_W{1'b1}} >> len);
  endfunction

  function automatic int route_key_len(input tb_route_t route);
    return VRF_W + int'(route.len);
  endfunction

  function automatic tb_key_t route_key(input tb_route_t route);
    return {route.vrf, route.addr} & tb_cut(route_key_len(route));
  endfunction

  function automatic bit covers(input tb_key_t prefix, input int len, input tb_key_t key);
    return ((prefix ^ key) & tb_cut(len)) == '0;
  endfunction

  function automatic bit same_prefix(input tb_route_t a, input tb_route_t b);
    return (a.ipv6 == b.ipv6) && (a.len == b.len) && (route_key(a) == route_key(b));
  endfunction

  function automatic int family_width(input bit ipv6);
    return ipv6 ? LPM_V6_LEN_MAX : LPM_V4_LEN_MAX;
  endfunction

  // random bits below the prefix, inside the family's address width
  function automatic logic [LPM_ADDR_W-1:0] fill_below(input logic [LPM_ADDR_W-1:0] addr,
                                                       input int len, input bit ipv6);
    logic [LPM_ADDR_W-1:0] noise;
    noise = {$urandom, $urandom};
    noise = noise & ~tb_addr_cut(len) & tb_addr_cut(family_width(ipv6));
    return (addr & tb_addr_cut(len)) | noise;
  endfunction

  class tb_pivot;
    tb_key_t                   key;
    int                        len;
    tb_route_t                 routes      [$];
    bit                        has_bucket;
    int                        bkt;
    bit                        def_valid;
    logic      [NEXTHOP_W-1:0] def_nexthop;

    function new(tb_key_t key_value, int len_value);
      key = key_value & tb_cut(len_value);
      len = len_value;
      has_bucket = 0;
      bkt = 0;
      def_valid = 0;
      def_nexthop = '0;
    endfunction
  endclass

  class tb_entry;
    bit                        ipv6;
    tb_key_t                   key;
    int                        len;
    tb_route_t                 routes      [$];
    tb_pivot                   pivots      [$];
    bit                        def_valid;
    logic      [NEXTHOP_W-1:0] def_nexthop;
    int                        banks       [$];
    int                        rows        [$];

    function new(tb_entry_key_t spec);
      ipv6 = spec.ipv6;
      key = spec.key & tb_cut(spec.len);
      len = spec.len;
      def_valid = 0;
      def_nexthop = '0;
    endfunction

    function bit has_pivot(tb_key_t node, int node_len);
      foreach (pivots[i]) begin
        if (pivots[i].len == node_len && pivots[i].key == (node & tb_cut(node_len))) return 1;
      end
      return 0;
    endfunction

    function tb_pivot longest_pivot(tb_key_t k, int k_len);
      tb_pivot best;
      best = null;
      foreach (pivots[i]) begin
        if (pivots[i].len <= k_len && covers(
                pivots[i].key, pivots[i].len, k
            ) && (best == null || pivots[i].len > best.len)) begin
          best = pivots[i];
        end
      end
      return best;
    endfunction

    // heavy-path walk from the pivot, the node closest to half of its routes becomes a pivot
    function bit split(tb_pivot pivot);
      int        n;
      tb_key_t   node;
      int        node_len;
      tb_key_t   best_node;
      int        best_len;
      int        best_score;
      int        count      [2];
      tb_key_t   child      [2];
      int        take;
      tb_pivot   fresh;
      tb_route_t keep       [$];
      n = pivot.routes.size();
      node = pivot.key;
      node_len = pivot.len;
      best_len = -1;
      best_score = n + 1;
      best_node = '0;
      while (node_len < KeyW) begin
        for (int b = 0; b < 2; b++) begin
          child[b] = node & tb_cut(node_len);
          child[b][KeyW-1-node_len] = 1'(b);
          count[b] = 0;
          foreach (pivot.routes[r]) begin
            if (route_key_len(
                    pivot.routes[r]
                ) > node_len && covers(
                    child[b], node_len + 1, route_key(pivot.routes[r])
                )) begin
              count[b]++;
            end
          end
        end
        if (count[0] == 0 && count[1] == 0) break;
        take = (count[1] > count[0]) ? 1 : 0;
        node = child[take];
        node_len++;
        if (count[take] >= 1 && count[take] <= n - 1 && !has_pivot(node, node_len)) begin
          if ((2 * count[take] - n < 0 ? n - 2 * count[take] : 2 * count[take] - n) < best_score) begin
            best_score = (2 * count[take] - n < 0) ? n - 2 * count[take] : 2 * count[take] - n;
            best_node  = node;
            best_len   = node_len;
          end
        end
      end
      if (best_len < 0) return 0;
      fresh = new(best_node, best_len);
      foreach (pivot.routes[r]) begin
        if (route_key_len(
                pivot.routes[r]
            ) >= best_len && covers(
                best_node, best_len, route_key(pivot.routes[r])
            )) begin
          fresh.routes.push_back(pivot.routes[r]);
        end else begin
          keep.push_back(pivot.routes[r]);
        end
      end
      pivot.routes = keep;
      pivots.push_back(fresh);
      return 1;
    endfunction

    function void build_pivots(int extra_splits);
      tb_pivot home;
      tb_pivot root;
      bit      found;
      int      tries;
      if (len >= VRF_W) begin
        root = new(key, len);
        pivots.push_back(root);
      end else begin
        foreach (routes[r]) begin
          if (!has_pivot({routes[r].vrf, 64'd0}, VRF_W)) begin
            root = new({routes[r].vrf, 64'd0}, VRF_W);
            pivots.push_back(root);
          end
        end
      end
      foreach (routes[r]) begin
        home = longest_pivot(route_key(routes[r]), route_key_len(routes[r]));
        if (home == null) $fatal(1, "route without a root pivot");
        home.routes.push_back(routes[r]);
      end
      // full buckets first, then a few splits for more pivots and rows
      do begin
        found = 0;
        foreach (pivots[i]) begin
          if (pivots[i].routes.size() > BucketMax) begin
            if (!split(pivots[i])) $fatal(1, "bucket cannot be split");
            found = 1;
            break;
          end
        end
      end while (found);
      tries = 0;
      while (extra_splits > 0 && tries < 4 * extra_splits + 8) begin
        int pick;
        tries++;
        pick = $urandom_range(pivots.size() - 1);
        if (pivots[pick].routes.size() >= 3) begin
          if (split(pivots[pick])) extra_splits--;
        end
      end
      if (pivots.size() > PivotMax) $fatal(1, "entry needs %0d pivots", pivots.size());
    endfunction
  endclass

  class tb_version;
    tb_route_t routes [$];
    tb_entry   entries[$];

    // reference answer: longest route of the family and vrf covering the address, optionally without one route
    function void best_route(input bit ipv6, input logic [VRF_W-1:0] vrf,
                             input logic [LPM_ADDR_W-1:0] addr, input bit use_skip,
                             input tb_route_t skip, output bit hit, output tb_route_t route);
      tb_key_t key;
      int      best_len;
      key = {vrf, addr};
      hit = 0;
      route = '0;
      best_len = -1;
      foreach (routes[r]) begin
        if (routes[r].ipv6 == ipv6 && routes[r].vrf == vrf && covers(
                route_key(routes[r]), route_key_len(routes[r]), key
            ) && int'(routes[r].len) > best_len && !(use_skip && routes[r] == skip)) begin
          best_len = int'(routes[r].len);
          route = routes[r];
          hit = 1;
        end
      end
    endfunction

    function tb_entry longest_entry(bit ipv6, tb_key_t k, int k_len);
      tb_entry best;
      best = null;
      foreach (entries[i]) begin
        if (entries[i].ipv6 == ipv6 && entries[i].len <= k_len && covers(
                entries[i].key, entries[i].len, k
            ) && (best == null || entries[i].len > best.len)) begin
          best = entries[i];
        end
      end
      return best;
    endfunction

    // structure from the given l1 keys, by the placement and default rules
    function void build(tb_entry_key_t keys[$], int extra_splits);
      entries.delete();
      foreach (keys[k]) begin
        tb_entry fresh;
        fresh = new(keys[k]);
        entries.push_back(fresh);
      end
      foreach (routes[r]) begin
        tb_entry home;
        if (routes[r].len == 0) continue;
        home = longest_entry(routes[r].ipv6, route_key(routes[r]), route_key_len(routes[r]));
        if (home == null) $fatal(1, "route outside every l1 entry");
        home.routes.push_back(routes[r]);
      end
      foreach (entries[e]) begin
        entries[e].build_pivots($urandom_range(extra_splits));
        set_defaults(entries[e]);
      end
    endfunction

    function void set_defaults(tb_entry entry);
      int best_len;
      best_len = -1;
      if (entry.len >= VRF_W) begin
        foreach (routes[r]) begin
          if (routes[r].ipv6 == entry.ipv6 && routes[r].len != 0 && route_key_len(
                  routes[r]
              ) < entry.len && covers(
                  route_key(routes[r]), route_key_len(routes[r]), entry.key
              ) && route_key_len(
                  routes[r]
              ) > best_len) begin
            best_len = route_key_len(routes[r]);
            entry.def_valid = 1;
            entry.def_nexthop = routes[r].nexthop;
          end
        end
      end
      foreach (entry.pivots[p]) begin
        tb_pivot pivot;
        pivot = entry.pivots[p];
        best_len = -1;
        if (pivot.len < VRF_W) continue;
        foreach (routes[r]) begin
          if (routes[r].ipv6 == entry.ipv6 && routes[r].len != 0 && route_key_len(
                  routes[r]
              ) < pivot.len && route_key_len(
                  routes[r]
              ) >= entry.len && covers(
                  route_key(routes[r]), route_key_len(routes[r]), pivot.key
              ) && route_key_len(
                  routes[r]
              ) > best_len) begin
            best_len = route_key_len(routes[r]);
            pivot.def_valid = 1;
            pivot.def_nexthop = routes[r].nexthop;
          end
        end
      end
    endfunction

    function bit has_prefix(tb_route_t route);
      foreach (routes[r]) begin
        if (same_prefix(routes[r], route)) return 1;
      end
      return 0;
    endfunction

    function tb_version copy();
      tb_version other;
      other = new();
      other.routes = routes;
      return other;
    endfunction
  endclass

endpackage
