// wh_tb_cover_pkg: named cover points of the test plan that the benches count themselves
// (Verilator's covergroups report no coverage to the test). A probe or class declares
// its points with declare() and counts with hit(); report() prints one line per point,
// "tb: cover: <point> <count>", which make coverage reads. A test that requires points
// (+require_cover=<point>,<point>... in the top-level bench) fails when one of them
// was not hit: missing() names the first such point.
package wh_tb_cover_pkg;
  longint unsigned hits[string];

  function automatic void declare(string point);
    if (!hits.exists(point)) hits[point] = 0;
  endfunction

  function automatic void hit(string point, longint unsigned n = 1);
    if (hits.exists(point)) hits[point] += n;
    else hits[point] = n;
  endfunction

  function automatic void report();
    foreach (hits[p]) $display("tb: cover: %s %0d", p, hits[p]);
  endfunction

  // required: comma-separated point names; returns the first that was not hit (an
  // undeclared name counts as not hit), or "" when all were hit.
  function automatic string missing(string required);
    string point;
    point = "";
    for (int i = 0; i <= required.len(); i++) begin
      if (i == required.len() || required[i] == ",") begin
        if (point != "" && (!hits.exists(point) || hits[point] == 0)) return point;
        point = "";
      end else begin
        point = {point, string'(required[i])};
      end
    end
    return "";
  endfunction
endpackage
