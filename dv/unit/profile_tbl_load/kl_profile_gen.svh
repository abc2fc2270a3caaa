// Random code profiles that obey the profile rules, and their images
`ifndef KL_PROFILE_GEN_SVH
`define KL_PROFILE_GEN_SVH

// GF(2^m) product by shift and reduce
function automatic int gen_gf_mul(int m, int a, int b);
  int poly;
  int product = 0;
  case (m)
    2: poly = 'b111;  // x^2 + x + 1
    3: poly = 'b1011;  // x^3 + x + 1
    4: poly = 'b10011;  // x^4 + x + 1
    5: poly = 'b100101;  // x^5 + x^2 + 1
    default: poly = 'b1000011;  // x^6 + x + 1
  endcase
  for (int i = 0; i < m; i++) begin
    if ((b >> i) & 1) product ^= a << i;
  end
  for (int i = 2 * m - 2; i >= m; i--) begin
    if ((product >> i) & 1) product ^= poly << (i - m);
  end
  return product;
endfunction

function automatic int gen_gf_inv(int m, int a);
  for (int x = 1; x < (1 << m); x++) begin
    if (gen_gf_mul(m, a, x) == 1) return x;
  end
  return 0;
endfunction

class kl_profile;
  // table layout of the build, written to header bytes 256 and 257
  static int msg_w = 5;
  static int field_limit = 4;

  int m;
  int z;
  int mb;
  int nb;
  int c;
  int crc;
  int phase_start[4];
  int erase_index;
  int zero_index;
  int punct;
  int schedule;
  // header version: 3 carries the schedule byte, 2 is flooding with byte 258 ignored
  int version = 3;

  // row-order list and column-order list
  int row[48];
  int col[48];
  int shift[48];
  int label[48];
  int order[48];

  // header bytes, rebuilt by build_header and free to corrupt afterwards
  bit [7:0] header[288];

  function int info_cols();
    return nb - mb;
  endfunction

  function int row_degree(int r);
    int count = 0;
    for (int i = 0; i < c; i++) if (row[i] == r) count++;
    return count;
  endfunction

  function int col_degree(int j);
    int count = 0;
    for (int i = 0; i < c; i++) if (col[i] == j) count++;
    return count;
  endfunction

  // A random valid profile. Rows, columns and the entries inside them come
  // in random order, so degree drops are exercised too.
  function void make_random(int lanes, int edges, int z_max = 128, int z_only = 0,
                            int m_only = 0);
    int grid[8][16];
    int count[8];
    int rows_of_row_order[$];
    int cols_of_col_order[$];
    int done = 0;
    while (!done) begin
      int ninfo;
      int total;
      int ok;
      m = (m_only != 0) ? m_only : $urandom_range(2, field_limit);
      if (z_only != 0) z = z_only;
      else do z = 16 * $urandom_range(1, 8); while ((z % lanes) != 0 || z > z_max);
      mb = $urandom_range(2, 8);
      ninfo = $urandom_range(1, 16 - mb);
      nb = mb + ninfo;
      for (int r = 0; r < 8; r++) begin
        count[r] = 0;
        for (int j = 0; j < 16; j++) grid[r][j] = 0;
      end

      // information columns of degree 2 or 3 on distinct rows
      for (int j = 0; j < ninfo; j++) begin
        int degree = (mb >= 3) ? $urandom_range(2, 3) : 2;
        int placed = 0;
        while (placed < degree) begin
          int r = $urandom_range(0, mb - 1);
          if (grid[r][j] == 0) begin
            grid[r][j] = 1;
            count[r]++;
            placed++;
          end
        end
      end

      // parity staircase
      for (int j = 0; j < mb; j++) begin
        grid[j][ninfo+j] = 1;
        grid[(j+1)%mb][ninfo+j] = 1;
        count[j]++;
        count[(j+1)%mb]++;
      end

      total = 0;
      ok = 1;
      for (int r = 0; r < mb; r++) begin
        total += count[r];
        if (count[r] < 4 || count[r] > 12) ok = 0;
      end
      if (total > 48 || total * z > edges) ok = 0;
      if (!ok) continue;
      c = total;

      // row-order list
      rows_of_row_order.delete();
      for (int r = 0; r < mb; r++) rows_of_row_order.push_back(r);
      rows_of_row_order.shuffle();
      begin
        int index = 0;
        foreach (rows_of_row_order[k]) begin
          int cols_here[$];
          int r = rows_of_row_order[k];
          for (int j = 0; j < nb; j++) if (grid[r][j]) cols_here.push_back(j);
          cols_here.shuffle();
          foreach (cols_here[q]) begin
            row[index]   = r;
            col[index]   = cols_here[q];
            shift[index] = (cols_here[q] >= ninfo) ? 0 : $urandom_range(0, z - 1);
            label[index] = $urandom_range(1, (1 << m) - 1);
            index++;
          end
        end
      end

      // labels of the parity cycle must not have ratio 1
      if (parity_ratio_is_one()) continue;
      make_col_order(1);
      done = 1;
    end

    crc = $urandom_range(0, 2);
    phase_start[0] = 1;
    for (int p = 1; p < 4; p++) phase_start[p] = phase_start[p-1] + $urandom_range(0, 5);
    erase_index = $urandom_range(0, 63);
    zero_index = $urandom_range(0, 63);
    punct = $urandom_range(0, (1 << nb) - 1) & $urandom_range(0, (1 << nb) - 1);
    schedule = $urandom_range(0, 1);
    version = schedule ? 3 : $urandom_range(2, 3);
    build_header();
  endfunction

  function bit parity_ratio_is_one();
    int lower = 1;
    int diag = 1;
    for (int i = 0; i < c; i++) begin
      if (col[i] >= info_cols()) begin
        if (row[i] == col[i] - info_cols()) diag = gen_gf_mul(m, diag, label[i]);
        else lower = gen_gf_mul(m, lower, label[i]);
      end
    end
    return lower == diag;
  endfunction

  // The other circulants of entry i's column, in column-order list order,
  // found by a search of the column-order list
  function void others_of(int i, output int others[$]);
    others.delete();
    for (int k = 0; k < c; k++) begin
      if (col[order[k]] == col[i] && order[k] != i) others.push_back(order[k]);
    end
  endfunction

  // list port entries with their precomputed flags, degrees and column links,
  // the label field field_limit bits wide
  function longint row_entry(int i);
    longint first = (i == 0) || (row[i] != row[i-1]);
    longint last = (i == c - 1) || (row[i] != row[i+1]);
    int label_end = 14 + field_limit;
    int others[$];
    longint other_a;
    longint other_b = 0;
    longint avail_a;
    longint avail_b = 0;
    longint degree_3 = 0;
    others_of(i, others);
    other_a = others[0];
    avail_a = (others[0] < i);
    if (others.size() == 2) begin
      other_b = others[1];
      avail_b = (others[1] < i);
      degree_3 = 1;
    end
    return longint'(row[i]) | (longint'(col[i]) << 3) | (longint'(shift[i]) << 7) |
        (longint'(label[i]) << 14) | (first << label_end) | (last << (label_end + 1)) |
        (longint'(row_degree(row[i])) << (label_end + 2)) | (other_a << (label_end + 6)) |
        (other_b << (label_end + 12)) | (avail_a << (label_end + 18)) |
        (avail_b << (label_end + 19)) | (degree_3 << (label_end + 20));
  endfunction

  function longint col_entry(int i);
    int k = order[i];
    longint first = (i == 0) || (col[k] != col[order[i-1]]);
    longint last = (i == c - 1) || (col[k] != col[order[i+1]]);
    int label_end = 14 + field_limit;
    return longint'(row[k]) | (longint'(col[k]) << 3) | (longint'(shift[k]) << 7) |
        (longint'(label[k]) << 14) | (longint'(k) << label_end) | (first << (label_end + 6)) |
        (last << (label_end + 7)) | (longint'(col_degree(col[k])) << (label_end + 8));
  endfunction

  // column-order list, columns in increasing or random order
  function void make_col_order(bit shuffle_cols);
    int cols[$];
    int index = 0;
    for (int j = 0; j < 16; j++) cols.push_back(j);
    if (shuffle_cols) cols.shuffle();
    foreach (cols[k]) begin
      int entries[$];
      for (int i = 0; i < c; i++) if (col[i] == cols[k]) entries.push_back(i);
      if (shuffle_cols) entries.shuffle();
      foreach (entries[q]) order[index++] = entries[q];
    end
  endfunction

  function void build_header();
    for (int i = 0; i < 288; i++) header[i] = 8'h00;
    header[0] = 8'h4B;
    header[1] = version;
    header[2] = m;
    header[3] = z;
    header[4] = mb;
    header[5] = nb;
    header[6] = c;
    header[7] = crc;
    for (int p = 0; p < 4; p++) header[8+p] = phase_start[p];
    header[12] = erase_index;
    header[13] = zero_index;
    header[14] = punct & 8'hFF;
    header[15] = (punct >> 8) & 8'hFF;
    for (int i = 0; i < c; i++) begin
      header[16+4*i] = row[i];
      header[17+4*i] = col[i];
      header[18+4*i] = shift[i];
      header[19+4*i] = label[i];
    end
    for (int i = 0; i < c; i++) header[208+i] = order[i];
    header[256] = msg_w;
    header[257] = field_limit;
    header[258] = (version == 3) ? schedule : $urandom_range(0, 255);
    for (int i = 259; i < 288; i++) header[i] = $urandom_range(0, 255);
  endfunction

  // The base code at field m with parity labels d0, d1 on the diagonal and
  // l0, l1 below it
  function void make_base_field(int z_value, int field, int d0, int d1, int l0, int l1);
    int info = 4;
    make_base(z_value, info);
    m = field;
    for (int i = 0; i < c; i++) label[i] = 1 + (i * 7) % ((1 << field) - 1);
    label[info] = d0;
    label[nb+info+1] = d1;
    label[nb+info] = l0;
    label[info+1] = l1;
    build_header();
  endfunction

  // A fixed small code: GF(4), Mb = 2, Nb = 6, four information
  // columns of degree 2, rows in order, columns in order
  function void make_base(int z_value, int info = 4);
    int index = 0;
    m  = 2;
    z  = z_value;
    mb = 2;
    nb = 2 + info;
    for (int r = 0; r < 2; r++) begin
      for (int j = 0; j < nb; j++) begin
        row[index]   = r;
        col[index]   = j;
        shift[index] = (j >= info) ? 0 : (3 * j + r) % z;
        label[index] = (j == info && r == 1) ? 2 : 1;
        index++;
      end
    end
    c = index;
    crc = 0;
    phase_start = '{1, 2, 4, 8};
    erase_index = 10;
    zero_index = 63;
    punct = 0;
    schedule = 0;
    make_col_order(0);
    build_header();
  endfunction

  // A code from a list of cells r * 16 + j in row order, labels 1
  function void make_cells(int z_value, int mb_value, int nb_value, int cells[$]);
    m  = 2;
    z  = z_value;
    mb = mb_value;
    nb = nb_value;
    c  = cells.size();
    foreach (cells[i]) begin
      row[i]   = cells[i] / 16;
      col[i]   = cells[i] % 16;
      shift[i] = (col[i] >= nb - mb) ? 0 : (3 * col[i] + row[i]) % z;
      label[i] = 1;
    end
    crc = 0;
    phase_start = '{1, 1, 1, 1};
    erase_index = 0;
    zero_index = 1;
    punct = 0;
    schedule = 1;
    make_col_order(0);
    build_header();
  endfunction

  // remove entry i from the row-order list
  function void remove_entry(int i);
    for (int k = i; k < c - 1; k++) begin
      row[k]   = row[k+1];
      col[k]   = col[k+1];
      shift[k] = shift[k+1];
      label[k] = label[k+1];
    end
    c--;
  endfunction

  // add an entry at position i of the row-order list
  function void insert_entry(int i, int r, int j, int s, int h);
    for (int k = c; k > i; k--) begin
      row[k]   = row[k-1];
      col[k]   = col[k-1];
      shift[k] = shift[k-1];
      label[k] = label[k-1];
    end
    row[i]   = r;
    col[i]   = j;
    shift[i] = s;
    label[i] = h;
    c++;
  endfunction
endclass

`endif
