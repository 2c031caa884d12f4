// The lines of expect.txt with the repeated blocks written out. The records between
// "L COUNT" and "L end" stand for COUNT copies, and shifts gives each copy's count of O
// records before it, by which its event and sequence numbers count on.
function automatic bit expect_lines(string path, ref string lines[$], ref int numbers[$],
                                    ref int shifts[$]);
  int fd;
  string line;
  string token;
  string body[$];
  int body_numbers[$];
  int body_events;
  int repeats;
  bit in_body;
  string words[$];
  int line_number;

  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    return 0;
  end
  line_number = 0;
  in_body = 0;
  repeats = 0;
  body_events = 0;
  while (!$feof(
      fd
  )) begin
    line = "";
    if ($fgets(line, fd) == 0) break;
    line_number++;
    if (blank_line(line)) continue;
    void'(first_token(line, token));
    if (token == "L") begin
      split_words(line, words);
      if (words.size() == 2 && words[1] == "end" && in_body) begin
        for (int r = 0; r < repeats; r++) begin
          foreach (body[b]) begin
            lines.push_back(body[b]);
            numbers.push_back(body_numbers[b]);
            shifts.push_back(r * body_events);
          end
        end
        in_body = 0;
      end else if (words.size() == 2 && !in_body && words[1].atoi() > 0) begin
        repeats = words[1].atoi();
        body.delete();
        body_numbers.delete();
        body_events = 0;
        in_body = 1;
      end else begin
        fail($sformatf("%s:%0d: cannot parse '%s'", path, line_number, line));
      end
    end else if (in_body && token == "A") begin
      fail($sformatf("%s:%0d: a discarded beat inside a repeated block", path, line_number));
    end else if (in_body) begin
      body.push_back(line);
      body_numbers.push_back(line_number);
      if (token == "O") body_events++;
    end else begin
      lines.push_back(line);
      numbers.push_back(line_number);
      shifts.push_back(0);
    end
  end
  $fclose(fd);
  if (in_body) fail($sformatf("%s: repeated block without its 'L end'", path));
  return 1;
endfunction
