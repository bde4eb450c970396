// =============================================================================
// tqm_stimulus.cpp : stimulus folder reader
// =============================================================================
#include "tqm_stimulus.h"

#include <cctype>
#include <cmath>
#include <fstream>
#include <sstream>
#include <stdexcept>

namespace tqm {

static std::runtime_error bad(const std::string &path, const std::string &what)
{
    return std::runtime_error(path + ": " + what);
}

static void read_samples(const std::string &path, StimChannel &channel)
{
    std::ifstream file(path, std::ios::binary);
    if (!file)
        throw bad(path, "cannot open");
    std::vector<char> raw((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
    if (raw.size() != (size_t)channel.nsamples * 4)
        throw bad(path, "size does not match nsamples");

    channel.i.resize(channel.nsamples);
    channel.q.resize(channel.nsamples);
    for (long k = 0; k < channel.nsamples; ++k) {
        const unsigned char *p = (const unsigned char *)&raw[4 * k];
        channel.i[k] = (int16_t)(p[0] | (p[1] << 8));
        channel.q[k] = (int16_t)(p[2] | (p[3] << 8));
        if (channel.i[k] < -2048 || channel.i[k] > 2047 || channel.q[k] < -2048 || channel.q[k] > 2047)
            throw bad(path, "sample outside 12 bits");
    }
}

static void read_symbols(const std::string &path, StimChannel &channel)
{
    std::ifstream file(path);
    if (!file)
        throw bad(path, "cannot open");
    int i, q;
    while (file >> i >> q) {
        channel.sym_i.push_back(i);
        channel.sym_q.push_back(q);
    }
    if ((long)channel.sym_i.size() != channel.nsym)
        throw bad(path, "symbol count does not match nsym");
}

// Event lists of ch<c>.txt, written as nested lists, such as [[30000, 10.0]]
static std::vector<StimEvent> parse_events(const std::string &text, int arity)
{
    std::vector<double> numbers;
    std::string number;
    for (char letter : text + " ") {
        if (std::isdigit((unsigned char)letter) || letter == '.' || letter == '-' || letter == '+' ||
            letter == 'e' || letter == 'E') {
            number += letter;
        } else if (!number.empty()) {
            numbers.push_back(std::stod(number));
            number.clear();
        }
    }
    std::vector<StimEvent> events;
    for (size_t k = 0; k + arity <= numbers.size(); k += arity) {
        StimEvent event;
        event.symbol = std::lround(numbers[k]);
        if (arity == 3) {
            event.length_us = numbers[k + 1];
            event.value = numbers[k + 2];
        } else {
            event.value = numbers[k + 1];
        }
        events.push_back(event);
    }
    return events;
}

static void read_notes(const std::string &path, StimChannel &channel)
{
    std::ifstream file(path);
    if (!file)
        return;
    std::string line;
    while (std::getline(file, line)) {
        const size_t equals = line.find(" = ");
        if (equals == std::string::npos)
            continue;
        const std::string key = line.substr(0, equals);
        const std::string value = line.substr(equals + 3);
        if (key == "rs_actual_hz")      channel.rs_actual_hz = std::stod(value);
        else if (key == "carrier_hz")   channel.carrier_hz = std::stod(value);
        else if (key == "impulses")     channel.impulses = parse_events(value, 3);
        else if (key == "phase_jumps")  channel.phase_jumps = parse_events(value, 2);
        else if (key == "level_steps")  channel.level_steps = parse_events(value, 2);
        else if (key == "dropouts") {
            for (const StimEvent &pair : parse_events(value, 2)) {
                StimEvent event;
                event.symbol = pair.symbol;
                event.length_us = pair.value;
                channel.dropouts.push_back(event);
            }
        }
    }
}

StimCase read_stimulus(const std::string &folder)
{
    StimCase stim;
    stim.folder = folder;
    const std::string manifest = folder + "/manifest.txt";
    std::ifstream file(manifest);
    if (!file)
        throw bad(manifest, "cannot open");

    std::string line;
    while (std::getline(file, line)) {
        std::istringstream words(line);
        std::string key;
        if (!(words >> key) || key[0] == '#')
            continue;

        if (key == "case") {
            std::string seed_word;
            words >> stim.name >> seed_word >> stim.seed;
            if (seed_word != "seed")
                throw bad(manifest, "malformed case line");
            continue;
        }
        if (key != "channel")
            throw bad(manifest, "unknown line: " + line);

        StimChannel channel;
        std::string iq_file, sym_file, field;
        words >> channel.index;
        while (words >> field) {
            if (field == "qam")             words >> channel.qam;
            else if (field == "rs_hz")      words >> channel.rs_hz;
            else if (field == "fs_hz")      words >> channel.fs_hz;
            else if (field == "present_hz") words >> channel.present_hz;
            else if (field == "nsamples")   words >> channel.nsamples;
            else if (field == "nsym")       words >> channel.nsym;
            else if (field == "esn0_db") {
                std::string value;
                words >> value;
                channel.esn0_db = (value == "inf") ? 1e9 : std::stod(value);
            }
            else if (field == "iq")         words >> iq_file;
            else if (field == "sym")        words >> sym_file;
            else
                throw bad(manifest, "unknown field " + field);
        }
        if (channel.index < 0 || channel.index > 15 || channel.qam == 0 || channel.fs_hz <= 0.0 ||
            channel.present_hz <= 0.0 || iq_file.empty() || sym_file.empty())
            throw bad(manifest, "incomplete channel line: " + line);

        read_samples(folder + "/" + iq_file, channel);
        read_symbols(folder + "/" + sym_file, channel);
        read_notes(folder + "/ch" + std::to_string(channel.index) + ".txt", channel);
        if (channel.rs_actual_hz <= 0.0)
            channel.rs_actual_hz = channel.rs_hz;
        stim.channels.push_back(std::move(channel));
    }
    if (stim.name.empty() || stim.channels.empty())
        throw bad(manifest, "no case line or no channel");
    return stim;
}

}  // namespace tqm
