// Loads generated source frames into sample planes and memory lines.
package kv_frame_io_pkg;

  import kv_pixel_pkg::*;

  // MEMORY IMAGE
  class kv_image;
    bit [511:0] line[int];  // 64-byte lines from offset 0 of the buffer

    function int byte_at(int offset);
      bit [511:0] word;
      word = line[offset / 64];
      return int'(word[(offset%64)*8+:8]);
    endfunction
  endclass

  // FRAME SET
  // One recipe rendered into buffers: meta.txt and buf<k>.hex from the frame script.
  class kv_frame_set;
    string dir;
    int    width;
    int    height;
    bit    p010;
    int    pitch;
    int    chroma_offset;
    int    buffers;
    kv_image images[$];
    kv_frame_planes planes[$];

    function new(string dir);
      this.dir = dir;
    endfunction

    // Returns 0 when a file is missing or malformed.
    function bit load();
      int fd;
      int fields;
      int fmt;
      fd = $fopen({dir, "/meta.txt"}, "r");
      if (fd == 0) begin
        $display("frame set %s: meta.txt not found", dir);
        return 0;
      end
      fields = $fscanf(fd, "%d %d %d %d %d %d", width, height, fmt, pitch, chroma_offset, buffers);
      $fclose(fd);
      if (fields != 6) begin
        $display("frame set %s: meta.txt has %0d fields", dir, fields);
        return 0;
      end
      p010 = (fmt == 1);
      for (int b = 0; b < buffers; b++) begin
        kv_image image;
        string name;
        name = $sformatf("%s/buf%0d.hex", dir, b);
        fd = $fopen(name, "r");
        if (fd == 0) begin
          $display("frame set %s: %s not found", dir, name);
          return 0;
        end
        image = new();
        while (!$feof(fd)) begin
          bit [511:0] word;
          if ($fscanf(fd, "%h\n", word) == 1) image.line[image.line.size()] = word;
          else break;
        end
        $fclose(fd);
        if (image.line.size() != (chroma_offset + pitch * height / 2) / 64) begin
          $display("frame set %s: %s has %0d lines", dir, name, image.line.size());
          return 0;
        end
        images.push_back(image);
        planes.push_back(decode(image));
      end
      return 1;
    endfunction

    function int sample_at(kv_image image, int offset);
      if (!p010) return image.byte_at(offset);
      return ((image.byte_at(offset + 1) << 8) | image.byte_at(offset)) >> 6;
    endfunction

    function kv_frame_planes decode(kv_image image);
      kv_frame_planes frame;
      int bps;
      bps = p010 ? 2 : 1;
      frame = new();
      frame.p010 = p010;
      frame.luma = new(width, height);
      frame.cb = new(width / 2, height / 2);
      frame.cr = new(width / 2, height / 2);
      for (int y = 0; y < height; y++)
        for (int x = 0; x < width; x++)
          frame.luma.sample[y*width+x] = sample_at(image, y * pitch + x * bps);
      for (int y = 0; y < height / 2; y++)
        for (int x = 0; x < width / 2; x++) begin
          frame.cb.sample[y*(width/2)+x] = sample_at(image, chroma_offset + y * pitch + 2 * x * bps);
          frame.cr.sample[y*(width/2)+x] =
              sample_at(image, chroma_offset + y * pitch + (2 * x + 1) * bps);
        end
      return frame;
    endfunction
  endclass

endpackage
