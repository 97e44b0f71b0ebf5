// One test code read from its case folder, with the testbench's own GF(2) helpers.
class lbo_tb_case;

  string           dir;
  int              n;
  int              m;
  int              sched_len;
  int              alpha;
  int              iters;
  int              lambda;
  bit [4095:0]     h_row[256];
  bit [255:0]      h_col[4096];
  int              prior[4096];
  int              rank;
  int              nonpivot[$];  // non-pivot columns in sorted order, from the last osd0
  bit [4095:0]     osd_set;  // OSD columns of the last osd0
  int unsigned     tbl_offset[$];
  bit [63:0]       tbl_word[$];

  // READ THE CASE FILES
  function string read_error(string name, string why);
    return $sformatf("%s/%s: %s", dir, name, why);
  endfunction

  function bit next_line(int fd, output string line);
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) return 0;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      return 1;
    end
    return 0;
  endfunction

  function string load(string case_dir);
    int    fd;
    string line;
    int    row;
    int    value;
    int unsigned offset;
    bit [63:0] word;

    dir = case_dir;

    fd  = $fopen({dir, "/params.txt"}, "r");
    if (fd == 0) return read_error("params.txt", "cannot open");
    if (!next_line(fd, line)) return read_error("params.txt", "no parameter line");
    if ($sscanf(line, "%d %d %d %d %d %d", n, m, sched_len, alpha, iters, lambda) != 6)
      return read_error("params.txt", "unparsed line");
    $fclose(fd);
    if (n < 1 || n > lbo_pkg::N_MAX || m < 1 || m > lbo_pkg::M_MAX)
      return read_error("params.txt", "size out of range");

    fd = $fopen({dir, "/h.txt"}, "r");
    if (fd == 0) return read_error("h.txt", "cannot open");
    for (int i = 0; i < 256; i++) h_row[i] = '0;
    foreach (h_col[j]) h_col[j] = '0;
    row = 0;
    while (next_line(
        fd, line
    )) begin
      if (row >= m) return read_error("h.txt", "too many rows");
      for (int j = 0; j < n; j++) begin
        if (j >= line.len()) return read_error("h.txt", $sformatf("row %0d is short", row));
        if (line[j] == "1") begin
          h_row[row][j] = 1'b1;
          h_col[j][row] = 1'b1;
        end else if (line[j] != "0") begin
          return read_error("h.txt", $sformatf("row %0d has a bad character", row));
        end
      end
      row++;
    end
    $fclose(fd);
    if (row != m) return read_error("h.txt", $sformatf("%0d rows, expected %0d", row, m));

    fd = $fopen({dir, "/priors.txt"}, "r");
    if (fd == 0) return read_error("priors.txt", "cannot open");
    row = 0;
    while (next_line(
        fd, line
    )) begin
      if (row >= n || $sscanf(line, "%d", value) != 1)
        return read_error("priors.txt", "unparsed line");
      prior[row] = value;
      row++;
    end
    $fclose(fd);
    if (row != n) return read_error("priors.txt", "wrong number of priors");

    fd = $fopen({dir, "/tables.txt"}, "r");
    if (fd == 0) return read_error("tables.txt", "cannot open");
    tbl_offset.delete();
    tbl_word.delete();
    while (next_line(
        fd, line
    )) begin
      if ($sscanf(line, "%h %h", offset, word) != 2)
        return read_error("tables.txt", "unparsed line");
      if (tbl_offset.size() > 0 && offset <= tbl_offset[$])
        return read_error("tables.txt", "offsets not ascending");
      tbl_offset.push_back(offset);
      tbl_word.push_back(word);
    end
    $fclose(fd);
    if (tbl_offset.size() == 0 || tbl_offset[0] != 0)
      return read_error("tables.txt", "no PARAM word");

    rank = rank_of_h();
    return "";
  endfunction

  // PARAMETER OVERRIDE
  function void set_params(int new_alpha, int new_iters, int new_lambda);
    alpha = new_alpha;
    iters = new_iters;
    lambda = new_lambda;
    tbl_word[0][44:40] = 5'(alpha);
    tbl_word[0][53:48] = 6'(iters);
    tbl_word[0][60:56] = 5'(lambda);
  endfunction

  // CODE WITH EMPTY CHECKS AND COLUMNS
  // Raises N and M without adding an edge, so only PARAM, the priors and zero ADJ and DENSE
  // units change in the tables. New columns take the prior given.
  function void pad(int new_n, int new_m, int new_prior);
    bit [63:0]   words[int unsigned];
    int unsigned adj_end;
    for (int j = n; j < new_n; j++) prior[j] = new_prior;
    n = new_n;
    m = new_m;
    foreach (tbl_offset[k]) words[tbl_offset[k]] = tbl_word[k];
    begin
      bit [63:0] param;
      param        = words[0];
      param[12:0]  = 13'(n);
      param[25:16] = 10'(m);
      words[0]     = param;
    end
    for (int w = 0; w < (n + 7) / 8; w++) begin
      bit [63:0] word;
      for (int k = 0; k < 8; k++) word[8*k+:8] = (8 * w + k < n) ? 8'(prior[8*w+k]) : 8'd0;
      words[lbo_pkg::TBL_PRIOR_BASE+8*w] = word;
    end
    adj_end = 8 * ((n + 7) / 8);
    for (int unsigned j = 0; j < adj_end; j++)
      if (!words.exists(lbo_pkg::TBL_ADJ_BASE + 8 * j)) words[lbo_pkg::TBL_ADJ_BASE+8*j] = '0;
    for (int unsigned j = 0; j < n * lbo_pkg::DENSE_UNIT; j++)
      if (!words.exists(lbo_pkg::TBL_DENSE_BASE + 8 * j)) words[lbo_pkg::TBL_DENSE_BASE+8*j] = '0;
    tbl_offset.delete();
    tbl_word.delete();
    foreach (words[offset]) begin
      tbl_offset.push_back(offset);
      tbl_word.push_back(words[offset]);
    end
    rank = rank_of_h();
  endfunction

  // Writes params.txt, h.txt and priors.txt for the reference model and takes the folder as
  // the case folder. Returns an empty string or what failed.
  function string write_files(string folder);
    int fd;
    if ($system({"mkdir -p ", folder}) != 0) return {"cannot make ", folder};
    fd = $fopen({folder, "/params.txt"}, "w");
    if (fd == 0) return {"cannot write ", folder, "/params.txt"};
    $fdisplay(fd, "%0d %0d %0d %0d %0d %0d", n, m, sched_len, alpha, iters, lambda);
    $fclose(fd);
    fd = $fopen({folder, "/h.txt"}, "w");
    if (fd == 0) return {"cannot write ", folder, "/h.txt"};
    for (int i = 0; i < m; i++) begin
      string row;
      row = "";
      for (int j = 0; j < n; j++) row = {row, h_row[i][j] ? "1" : "0"};
      $fdisplay(fd, "%s", row);
    end
    $fclose(fd);
    fd = $fopen({folder, "/priors.txt"}, "w");
    if (fd == 0) return {"cannot write ", folder, "/priors.txt"};
    for (int j = 0; j < n; j++) $fdisplay(fd, "%0d", prior[j]);
    $fclose(fd);
    dir = folder;
    return "";
  endfunction

  // SYNDROME AND COST
  function bit [255:0] syndrome_of(bit [4095:0] e);
    bit [255:0] s;
    s = '0;
    for (int i = 0; i < m; i++) s[i] = ^(h_row[i] & e);
    return s;
  endfunction

  function int cost(bit [4095:0] e);
    int sum;
    sum = 0;
    for (int j = 0; j < n; j++) if (e[j]) sum += prior[j];
    return sum;
  endfunction

  function bit [4095:0] random_error(int weight);
    bit [4095:0] e;
    e = '0;
    for (int w = 0; w < weight && w < n; w++) begin
      int j;
      do j = $urandom_range(n - 1); while (e[j]);
      e[j] = 1'b1;
    end
    return e;
  endfunction

  function bit [255:0] random_syndrome();
    bit [255:0] s;
    s = '0;
    for (int i = 0; i < m; i++) s[i] = 1'($urandom_range(1));
    return s;
  endfunction

  function int syndrome_beats();
    return (m + 63) / 64;
  endfunction

  function int soft_beats();
    return (m + 7) / 8;
  endfunction

  function int correction_beats();
    return (n + 63) / 64;
  endfunction

  // LAYER BOUNDARIES
  // A PARAM4 word with the G - 1 boundaries that a bank of G layers uses drawn from 0 to top,
  // M when top is negative. The unused boundaries lie between the last used one and 511,
  // because every boundary of the word must be non-decreasing.
  function bit [63:0] random_bounds(int layer_count, int top = -1);
    int bounds[lbo_pkg::LAYER_BOUNDS];
    int used[$];
    if (top < 0) top = m;
    for (int g = 1; g < layer_count; g++) used.push_back($urandom_range(top));
    used.sort();
    foreach (bounds[k]) begin
      if (k < used.size()) bounds[k] = used[k];
      else bounds[k] = $urandom_range(511, (k == 0) ? 0 : bounds[k-1]);
    end
    return pack_bounds(bounds);
  endfunction

  // Layers of equal size, as near as M allows
  function bit [63:0] even_bounds(int layer_count);
    int bounds[lbo_pkg::LAYER_BOUNDS];
    foreach (bounds[k]) bounds[k] = (k + 1 < layer_count) ? (k + 1) * m / layer_count : 511;
    return pack_bounds(bounds);
  endfunction

  function bit [63:0] pack_bounds(int bounds[lbo_pkg::LAYER_BOUNDS]);
    bit [63:0] word;
    word = '0;
    foreach (bounds[k]) word[9*k+:9] = 9'(bounds[k]);
    return word;
  endfunction

  // Layer of a check in a bank of G layers
  function int layer_of(int check, int layer_count, bit [63:0] bounds);
    int layer;
    layer = 0;
    for (int g = 1; g < layer_count; g++) if (check >= int'(bounds[9*(g-1)+:9])) layer = g;
    return layer;
  endfunction

  // A table word of the case folder, such as the PARAM3 and PARAM4 of a layered case
  function bit table_word(int unsigned offset, output bit [63:0] word);
    foreach (tbl_offset[k])
    if (tbl_offset[k] == offset) begin
      word = tbl_word[k];
      return 1;
    end
    word = '0;
    return 0;
  endfunction

  // ELIMINATION AND RANK OF H
  // Reduces column j against the basis and adds it when it is independent. Returns 1 for a
  // pivot.
  function bit reduce_column(int j, ref bit [255:0] basis[256], ref int lead[256], ref int count);
    bit [255:0] v;
    v = h_col[j];
    for (int b = 0; b < count; b++) if (v[lead[b]]) v ^= basis[b];
    if (v == '0) return 0;
    for (int i = 0; i < m; i++) begin
      if (v[i]) begin
        lead[count] = i;
        break;
      end
    end
    basis[count] = v;
    count++;
    return 1;
  endfunction

  function int rank_of_h();
    bit [255:0] basis[256];
    int         lead [256];
    int         count;
    count = 0;
    for (int j = 0; j < n; j++) void'(reduce_column(j, basis, lead, count));
    return count;
  endfunction

  // OSD-0 FROM POSTERIORS
  // Sorts by bin with ties by index and eliminates over the sorted columns. Returns 0 when the
  // syndrome is inconsistent.
  function bit osd0(int post[4096], bit [255:0] s, output bit [4095:0] e0, output int r);
    int         order    [  $];
    int         bin[4096];
    bit [255:0] basis    [256];
    int         lead     [256];
    int         pivot_col[256];
    bit [255:0] v;
    int         count;

    for (int j = 0; j < n; j++) begin
      int q;
      q = (post[j] >= 0) ? post[j] / 4 : -((-post[j] + 3) / 4);
      if (q < -32) q = -32;
      if (q > 31) q = 31;
      bin[j] = q + 32;
    end
    for (int b = 0; b < 64; b++) for (int j = 0; j < n; j++) if (bin[j] == b) order.push_back(j);

    // Pivot columns in sorted order, among the OSD columns only
    count = 0;
    nonpivot.delete();
    osd_set = '0;
    foreach (order[k]) begin
      if (k >= osd_cols(n)) break;
      osd_set[order[k]] = 1'b1;
      if (reduce_column(order[k], basis, lead, count)) pivot_col[count-1] = order[k];
      else nonpivot.push_back(order[k]);
    end
    r = count;

    // Consistency of s against the reduced basis, then the solution on the pivots
    v = s;
    for (int b = 0; b < count; b++) if (v[lead[b]]) v ^= basis[b];
    if (v != '0) begin
      e0 = '0;
      return 0;
    end
    e0 = solve_on_pivots(s, pivot_col, count);
    return 1;
  endfunction

  // Solves H e = s with e zero outside the given pivot columns.
  function bit [4095:0] solve_on_pivots(bit [255:0] s, int pivot_col[256], int count);
    bit [255:0] col [256];
    bit [4095:0] e;
    int         row;
    for (int b = 0; b < count; b++) col[b] = h_col[pivot_col[b]];

    // Row reduction of the m x count system
    e = '0;
    begin
      bit [255:0] a    [256];  // a[i] is row i over the pivot index b
      bit         y    [256];
      int         where[256];
      for (int i = 0; i < m; i++) begin
        a[i] = '0;
        for (int b = 0; b < count; b++) a[i][b] = col[b][i];
        y[i] = s[i];
      end
      row = 0;
      for (int b = 0; b < count; b++) begin
        int p;
        p = -1;
        for (int i = row; i < m; i++) begin
          if (a[i][b]) begin
            p = i;
            break;
          end
        end
        where[b] = row;
        if (p < 0) continue;
        if (p != row) begin
          bit [255:0] t;
          bit         ty;
          t = a[p];
          a[p] = a[row];
          a[row] = t;
          ty = y[p];
          y[p] = y[row];
          y[row] = ty;
        end
        for (int i = 0; i < m; i++) begin
          if (i != row && a[i][b]) begin
            a[i] ^= a[row];
            y[i] ^= y[row];
          end
        end
        row++;
      end
      for (int b = 0; b < count; b++) if (y[where[b]]) e[pivot_col[b]] = 1'b1;
    end
    return e;
  endfunction

endclass
