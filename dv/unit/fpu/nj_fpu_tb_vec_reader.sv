// nj_fpu_tb_vec_reader: reads vector files written by gen_vectors.py (one operation per
// line, hexadecimal fields: op fmt dst_fmt int_unsigned rm op0 op1 op2 result flags kind).
class nj_fpu_tb_vec_reader;
  // Appends the vectors of the file at path to q; returns the number read, or -1 when the
  // file cannot be opened or a line does not parse.
  static function automatic int load(string path, string name, ref nj_fpu_tb_vec q[$]);
    int fd;
    int n;
    int lineno;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    n = 0;
    lineno = 0;
    forever begin
      nj_fpu_tb_vec v;
      logic [63:0] f[11];
      int got;
      got = $fgets(text, fd);
      if (got == 0) break;
      lineno++;
      if (text.len() < 2 || text[0] == "#") continue;
      got = $sscanf(
          text,
          "%h %h %h %h %h %h %h %h %h %h %h",
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9],
          f[10]
      );
      if (got != 11) begin
        $display("vector file %s line %0d does not parse: %s", name, lineno, text);
        $fclose(fd);
        return -1;
      end
      v = new();
      v.op = nj_fp_pkg::nj_fpu_op_e'(f[0][4:0]);
      v.fmt = nj_fp_pkg::nj_fp_fmt_e'(f[1][1:0]);
      v.dst_fmt = nj_fp_pkg::nj_fp_fmt_e'(f[2][1:0]);
      v.int_unsigned = f[3][0];
      v.rm = nj_fp_pkg::nj_fp_rm_e'(f[4][2:0]);
      v.operand[0] = f[5];
      v.operand[1] = f[6];
      v.operand[2] = f[7];
      v.result = f[8];
      v.flags = f[9][4:0];
      v.special = f[10][0];
      v.src = name;
      v.line = lineno;
      q.push_back(v);
      n++;
    end
    $fclose(fd);
    return n;
  endfunction
endclass
