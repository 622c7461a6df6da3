// =============================================================================
// tq_spp_ref_pkg.sv : reference SPP costs and ranking
// =============================================================================

package tq_spp_ref_pkg;

  // Ranking of one 4x4 block as the read port shows it
  typedef struct {
    int m1;
    int m2;
    bit has2;
    int c1;
    int c2;
  } spp_rank;

  class spp_ref;
    // Pixel letters a to p of Table 4 as raster indices
    localparam int A = 0, B = 1, C = 2, D = 3, E = 4, F = 5, G = 6, H = 7;
    localparam int I = 8, J = 9, K = 10, L = 11, M = 12, N = 13, O = 14, P = 15;

    static function int ad(byte unsigned px[16], int x, int y);
      int d = int'(px[x]) - int'(px[y]);
      return (d < 0) ? -d : d;
    endfunction

    static function void costs(byte unsigned px[16], output int c[9]);
      c[0] = ad(px, A, M) + ad(px, B, N) + ad(px, C, O) + ad(px, D, P) + ad(px, E, M) +
          ad(px, D, L);
      c[1] = ad(px, A, D) + ad(px, E, H) + ad(px, I, L) + ad(px, M, P) + ad(px, B, D) +
          ad(px, M, O);
      c[2] = ad(px, A, P) + ad(px, D, M) + ad(px, F, P) + ad(px, G, M) + ad(px, E, L) +
          ad(px, H, I);
      c[3] = ad(px, D, M) + ad(px, C, I) + ad(px, H, N) + ad(px, J, D) + ad(px, G, M);
      c[4] = ad(px, A, P) + ad(px, B, L) + ad(px, E, O) + ad(px, F, P) + ad(px, A, K);
      c[5] = ad(px, A, J) + ad(px, E, N) + ad(px, B, K) + ad(px, F, O) + ad(px, C, L) +
          ad(px, G, P);
      c[6] = ad(px, A, G) + ad(px, B, H) + ad(px, E, K) + ad(px, F, L) + ad(px, I, O) +
          ad(px, J, P);
      c[7] = ad(px, B, I) + ad(px, F, M) + ad(px, C, J) + ad(px, G, N) + ad(px, D, K) +
          ad(px, H, N);
      c[8] = ad(px, D, F) + ad(px, C, E) + ad(px, H, J) + ad(px, G, I) + ad(px, L, N) +
          ad(px, K, M);
    endfunction

    // Modes whose samples exist for raster block blk, with the MB's {D, B, A}
    // and every block of the same MB available
    static function bit [8:0] available(int blk, bit [2:0] avail_dba);
      bit left, top, corner;
      bit [8:0] ok;
      int bx = blk % 4;
      int by = blk / 4;
      left = (bx > 0) || avail_dba[0];
      top  = (by > 0) || avail_dba[1];
      if (bx > 0 && by > 0) corner = 1'b1;
      else if (bx > 0) corner = avail_dba[1];
      else if (by > 0) corner = avail_dba[0];
      else corner = avail_dba[2];
      ok[0] = top;
      ok[1] = left;
      ok[2] = 1'b1;
      ok[3] = top;
      ok[4] = top && left && corner;
      ok[5] = top && left && corner;
      ok[6] = top && left && corner;
      ok[7] = top;
      ok[8] = left;
      return ok;
    endfunction

    // Sort the available modes by cost, then by mode number
    static function spp_rank rank(byte unsigned px[16], int blk, bit [2:0] avail_dba);
      int c[9];
      int order[$];
      bit [8:0] ok = available(blk, avail_dba);
      spp_rank r;
      costs(px, c);
      for (int m = 0; m < 9; m++) begin
        int at;
        if (!ok[m]) continue;
        at = order.size();
        for (int k = 0; k < order.size(); k++) begin
          if (c[m] < c[order[k]]) begin
            at = k;
            break;
          end
        end
        order.insert(at, m);
      end
      r.m1   = order[0];
      r.c1   = c[order[0]];
      r.has2 = order.size() > 1;
      r.m2   = r.has2 ? order[1] : 0;
      r.c2   = r.has2 ? c[order[1]] : 0;
      return r;
    endfunction
  endclass

endpackage
